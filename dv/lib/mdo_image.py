"""Schedule image writer."""

from dataclasses import dataclass, field

from mdo_defs import D

HEADER_BYTES = 128
BUFFER_ENTRY_BYTES = D.BUFE_BITS // 8
VERTEX_BYTES = D.VREC_BITS // 8
EDGE_BYTES = D.EDGE_ENTRY_BITS // 8

# Header fields are 32-bit words at their LSB positions
HEADER_FIELDS = {
    "magic": D.HDR_MAGIC_LSB,
    "version": D.HDR_VERSION_LSB,
    "vertex_count": D.HDR_VERTEX_COUNT_LSB,
    "edge_count": D.HDR_EDGE_COUNT_LSB,
    "buffer_count": D.HDR_BUFFER_COUNT_LSB,
    "root_start": D.HDR_ROOT_START_LSB,
    "root_count": D.HDR_ROOT_COUNT_LSB,
    "scratch_bytes": D.HDR_SCRATCH_BYTES_LSB,
    "vertex_offset": D.HDR_VERTEX_OFFSET_LSB,
    "edge_offset": D.HDR_EDGE_OFFSET_LSB,
    "image_bytes": D.HDR_IMAGE_BYTES_LSB,
}

# Vertex record fields: (lsb, width of the slot the writer may fill)
VERTEX_FIELDS = {
    "opcode": (D.VREC_OPCODE_LSB, 4),
    "fmt": (D.VREC_FORMAT_LSB, 4),
    "op": (D.VREC_OPERATOR_LSB, 4),
    "saturate": (D.VREC_SATURATE_BIT, 1),
    "any_source": (D.VREC_ANY_SOURCE_BIT, 1),
    "any_tag": (D.VREC_ANY_TAG_BIT, 1),
    "buf_a": (D.VREC_BUFFER_A_LSB, 4),
    "buf_b": (D.VREC_BUFFER_B_LSB, 4),
    "comm": (D.VREC_COMM_LSB, 8),
    "rank": (D.VREC_RANK_LSB, 32),
    "tag": (D.VREC_TAG_LSB, 32),
    "length": (D.VREC_LENGTH_LSB, 32),
    "off_a": (D.VREC_OFFSET_A_LSB, 32),
    "off_b": (D.VREC_OFFSET_B_LSB, 32),
    "succ_start": (D.VREC_SUCC_START_LSB, 32),
    "succ_count": (D.VREC_SUCC_COUNT_LSB, 32),
}


def align(value, unit=128):
    return (value + unit - 1) // unit * unit


def put_field(word, lsb, width, value):
    mask = (1 << width) - 1
    assert 0 <= value <= mask, f"value {value:#x} does not fit {width} bits"
    return word & ~(mask << lsb) | (value << lsb)


@dataclass
class Buffer:
    addr: int
    size: int
    scratch: bool = False
    remote: bool = False
    flags: int = None

    def encode(self):
        flags = self.flags
        if flags is None:
            flags = (int(self.scratch) << D.BUFE_FLAG_SCRATCH) | (int(self.remote) << D.BUFE_FLAG_REMOTE)
        word = self.addr | (self.size << D.BUFE_SIZE_LSB) | (flags << D.BUFE_FLAGS_LSB)
        return word.to_bytes(BUFFER_ENTRY_BYTES, "little")


@dataclass
class Vertex:
    opcode: int = D.OPC_NOP
    fmt: int = 0
    op: int = 0
    saturate: bool = False
    any_source: bool = False
    any_tag: bool = False
    buf_a: int = 0
    buf_b: int = 0
    comm: int = 0
    rank: int = 0
    tag: int = 0
    length: int = 0
    off_a: int = 0
    off_b: int = 0
    succ: list = field(default_factory=list)
    succ_start: int = None
    succ_count: int = None

    def encode(self, start):
        word = 0
        values = dict(self.__dict__)
        values["succ_start"] = start if self.succ_start is None else self.succ_start
        values["succ_count"] = len(self.succ) if self.succ_count is None else self.succ_count
        for name, (lsb, width) in VERTEX_FIELDS.items():
            word = put_field(word, lsb, width, int(values[name]))
        return word.to_bytes(VERTEX_BYTES, "little")


class ScheduleImage:
    """A schedule graph and its encoding.

    Successor spans are laid out after the root span in vertex order, so a
    graph built from `root` and each vertex's `succ` list always tiles. Any
    header field, a vertex's span fields or the whole edge array can be
    overridden to build images that the loader must reject.
    """

    def __init__(self, vertices=None, root=None, buffers=None, scratch_bytes=0):
        self.vertices = list(vertices or [])
        self.root = list(root or [])
        self.buffers = list(buffers or [])
        self.scratch_bytes = scratch_bytes
        self.header = {}
        self.edge_array = None
        self.tail_pad = 0

    def add(self, vertex):
        self.vertices.append(vertex)
        return len(self.vertices) - 1

    def edges(self):
        if self.edge_array is not None:
            return list(self.edge_array)
        edges = list(self.root)
        for vertex in self.vertices:
            edges.extend(vertex.succ)
        return edges

    def layout(self):
        """Return the header fields as they will be written."""
        edges = self.edges()
        vertex_offset = align(HEADER_BYTES + BUFFER_ENTRY_BYTES * len(self.buffers))
        edge_offset = align(vertex_offset + VERTEX_BYTES * len(self.vertices))
        fields = {
            "magic": D.IMG_MAGIC,
            "version": D.IMG_VERSION,
            "vertex_count": len(self.vertices),
            "edge_count": len(edges),
            "buffer_count": len(self.buffers),
            "root_start": 0,
            "root_count": len(self.root),
            "scratch_bytes": self.scratch_bytes,
            "vertex_offset": vertex_offset,
            "edge_offset": edge_offset,
            "image_bytes": edge_offset + EDGE_BYTES * len(edges) + self.tail_pad,
        }
        fields.update(self.header)
        return fields

    def encode(self):
        fields = self.layout()
        edges = self.edges()
        header = 0
        for name, lsb in HEADER_FIELDS.items():
            header = put_field(header, lsb, 32, fields[name])

        # Place the arrays where the written layout says, even if it is bogus
        vertex_offset = align(HEADER_BYTES + BUFFER_ENTRY_BYTES * len(self.buffers))
        edge_offset = align(vertex_offset + VERTEX_BYTES * len(self.vertices))
        vertex_offset = fields["vertex_offset"] if "vertex_offset" in self.header else vertex_offset
        edge_offset = fields["edge_offset"] if "edge_offset" in self.header else edge_offset
        size = max(
            fields["image_bytes"],
            edge_offset + EDGE_BYTES * len(edges),
            vertex_offset + VERTEX_BYTES * len(self.vertices),
            HEADER_BYTES + BUFFER_ENTRY_BYTES * len(self.buffers),
        )
        image = bytearray(size)
        image[0:HEADER_BYTES] = header.to_bytes(HEADER_BYTES, "little")

        # Write buffer table
        for index, buffer in enumerate(self.buffers):
            offset = HEADER_BYTES + BUFFER_ENTRY_BYTES * index
            image[offset : offset + BUFFER_ENTRY_BYTES] = buffer.encode()

        # Write vertex records with their span starts
        start = len(self.root)
        for index, vertex in enumerate(self.vertices):
            offset = vertex_offset + VERTEX_BYTES * index
            image[offset : offset + VERTEX_BYTES] = vertex.encode(start)
            start += len(vertex.succ)

        # Write edge array
        for index, successor in enumerate(edges):
            offset = edge_offset + EDGE_BYTES * index
            image[offset : offset + EDGE_BYTES] = (successor & 0xFFFFFFFF).to_bytes(EDGE_BYTES, "little")
        return bytes(image)

    def length(self):
        """LOAD length that matches the header."""
        return self.layout()["image_bytes"]
