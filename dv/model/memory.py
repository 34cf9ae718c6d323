"""Sparse byte memory for the model."""


class SparseBytes:
    def __init__(self):
        self.pages = {}

    def read(self, addr, length):
        out = bytearray(length)
        position = 0
        while position < length:
            page, offset = divmod(addr + position, 4096)
            count = min(4096 - offset, length - position)
            data = self.pages.get(page)
            if data is not None:
                out[position : position + count] = data[offset : offset + count]
            position += count
        return bytes(out)

    def write(self, addr, data):
        position = 0
        while position < len(data):
            page, offset = divmod(addr + position, 4096)
            count = min(4096 - offset, len(data) - position)
            block = self.pages.setdefault(page, bytearray(4096))
            block[offset : offset + count] = data[position : position + count]
            position += count
