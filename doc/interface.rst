=================================
Murdo-COE interface specification
=================================

Murdo-COE is a collective offload engine for a 400 Gb/s RDMA NIC. Host
software places a compiled schedule in host memory and submits it through a
ring. The engine loads the dependency graph into its own tables, releases each
operation when all its predecessors have completed, runs sends and receives
through a rendezvous protocol with its peers, reduces received data against a
local operand on the way to memory, and reports each command on a completion
ring. This document specifies everything you can observe at the ports and
registers. You can write a reference model from it without reading the RTL.

The engine has one clock (``clk``) and one active-low asynchronous reset
(``rst_n``). Every port is synchronous to ``clk``.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Parameter
     - Values
     - Meaning
   * - ``VARIANT``
     - 0 or 1
     - 0 builds COE-A (machine learning formats), 1 builds COE-H (HPC
       formats). The variants differ only in the reduction formats and
       operators that the loader accepts and the datapath computes.

Ports
=====

Handshake rules
---------------

Every valid and ready pair follows the AXI rules. A transfer takes place in a
cycle in which both are high. Once valid is high it stays high, with a stable
payload, until the transfer takes place. Ready may depend on valid, and valid
never depends on ready. The engine keeps these rules on its outputs and
relies on them at its inputs. No stream port has TKEEP or TSTRB, and only
``s_axis_rxd`` has TLAST, so every other stream transfer is one complete item.

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Engine clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low (see Reset)

Register interface (s_axil)
---------------------------

AXI4-Lite subordinate with a 16-bit byte address and 32-bit data.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Description
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - Write byte address, bits [1:0] ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte enables. A byte lane whose strobe is clear is not written.
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - Always OKAY
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_araddr``
     - in
     - 16
     - Read byte address, bits [1:0] ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Always OKAY

The write address and write data may arrive in either order or together. A
write takes effect once both have been accepted, and its response follows.
The register interface handles one read and one write at a time, so a second
request is accepted only after the response of the first has been taken.
Each of ``s_axil_awready`` and ``s_axil_wready`` is low from the acceptance of
its own half of a write until the write's B handshake, and both are high again
in the cycle after that handshake.

Memory manager (m_axi)
----------------------

AXI4 manager with 1,024-bit data and 64-bit addresses. It carries ring
fetches, completion and interrupt writes, schedule fetches, operand reads,
received data, copies and scratchpad traffic.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Description
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_awid``
     - out
     - 6
     - Write tag, unique among outstanding write bursts
   * - ``m_axi_awaddr``
     - out
     - 64
     - Burst address, 128-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 7 (128 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_awlock``
     - out
     - 1
     - Always 0
   * - ``m_axi_awcache``
     - out
     - 4
     - Always 0b0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``
     - out
     - 3
     - Always 0
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_wdata``
     - out
     - 1,024
     - Write data, byte 0 in bits [7:0]
   * - ``m_axi_wstrb``
     - out
     - 128
     - Byte enables
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_bid``
     - in
     - 6
     - Write tag of the response
   * - ``m_axi_bresp``
     - in
     - 2
     - Anything other than OKAY is an error
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_arid``
     - out
     - 6
     - Read tag, unique among outstanding reads
   * - ``m_axi_araddr``
     - out
     - 64
     - Burst address, 128-byte aligned
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arlock``,
       ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 3, 2, 1, 4, 3
     - Same fixed values as on the write address channel
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``m_axi_rid``
     - in
     - 6
     - Read tag of the beat
   * - ``m_axi_rdata``
     - in
     - 1,024
     - Read data
   * - ``m_axi_rresp``
     - in
     - 2
     - Anything other than OKAY is an error
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst

The following rules hold for every transaction.

* A burst is at most 2 KB (16 beats) and never crosses a 2 KB address
  boundary.
* At most 64 reads and 64 write bursts are outstanding, each with its own ID.
  Read data of different IDs may interleave and may return in any order.
* ``m_axi_rready`` and ``m_axi_bready`` are high whenever STATUS.READY is set,
  so a read response is never back-pressured.
* Write data follows the order of the write addresses, as AXI4 requires.
* Bytes that a write does not change have their strobes clear. This applies to
  the ends of a transfer whose length is not a multiple of 128 bytes, to
  completion entries and to interrupt messages.
* A response that is not OKAY on any beat marks the whole transaction as
  failed. What follows depends on the owner (see Errors and abort and Fatal
  errors).

The order of transactions, the split of a transfer into bursts within these
rules and the choice of IDs are free. A reference model compares memory
contents and ring entries, not the transaction sequence.

Transport streams
-----------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Description
   * - ``m_axis_wr_tvalid``, ``m_axis_wr_tready``
     - out, in
     - 1
     - Work request handshake
   * - ``m_axis_wr_tdata``
     - out
     - 256
     - One work request (see Work requests)
   * - ``s_axis_cpl_tvalid``, ``s_axis_cpl_tready``
     - in, out
     - 1
     - Completion handshake
   * - ``s_axis_cpl_tdata``
     - in
     - 256
     - One work request completion
   * - ``m_axis_ctl_tvalid``, ``m_axis_ctl_tready``
     - out, in
     - 1
     - Outgoing control message handshake
   * - ``m_axis_ctl_tdata``
     - out
     - 512
     - Payload of one SEND_INLINE work request (see Control messages)
   * - ``s_axis_ctl_tvalid``, ``s_axis_ctl_tready``
     - in, out
     - 1
     - Incoming control message handshake
   * - ``s_axis_ctl_tdata``
     - in
     - 512
     - One control message from a peer
   * - ``s_axis_ctl_tuser``
     - in
     - 16
     - Transport peer number of the sender
   * - ``s_axis_rxd_tvalid``, ``s_axis_rxd_tready``
     - in, out
     - 1
     - Receive data handshake
   * - ``s_axis_rxd_tdata``
     - in
     - 1,024
     - One beat of an RDMA read response, byte 0 in bits [7:0]
   * - ``s_axis_rxd_tuser``
     - in
     - 8
     - Tag of the RDMA read work request that the beat belongs to
   * - ``s_axis_rxd_tlast``
     - in
     - 1
     - Last beat of the response

An outgoing control message is one SEND_INLINE work request on
``m_axis_wr`` together with one beat on ``m_axis_ctl``. They are paired by
order alone, so the n-th beat accepted on ``m_axis_ctl`` is the message of the
n-th SEND_INLINE accepted on ``m_axis_wr``. The engine offers the two at the
same time and neither stream waits for the other, so you may accept them in
any order and in different cycles.

The transport delivers control messages reliably and in order per peer. It
returns exactly one completion for every work request, including one that the
engine has already timed out. The rules for ``s_axis_rxd`` are given under
Receive data.

Registers
=========

Every register is 32 bits wide. Addresses not listed read as 0 and ignore
writes, and every access gets an OKAY response. Fields not listed are reserved,
read as 0 and ignore writes. Access types are RO (read only), RW (read and
write), W1 (write 1 to act, reads 0) and CMD (a write starts a command, a read
returns its status).

.. list-table::
   :header-rows: 1
   :widths: 8 18 7 12 55

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D444F43
     - Identification
   * - 0x004
     - VERSION
     - RO
     - 0x00000100 (COE-A), 0x00010100 (COE-H)
     - [15:0] version 0x0100, [16] variant (0 COE-A, 1 COE-H)
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] READY, [1] FATAL, [2] XPORT_IDLE
   * - 0x00C
     - CONTROL
     - RW, W1
     - 0
     - [0] ENABLE (RW), [1] CREDIT_LOAD (W1)
   * - 0x010
     - INCARNATION
     - RW
     - 0
     - [3:0] upper bits of every slot generation
   * - 0x014
     - FATAL_CAUSE
     - RO
     - 0
     - [7:0] cause of the first fatal error
   * - 0x020
     - SQ_BASE_LO
     - RW
     - 0
     - [31:12] submission ring base, bits [11:0] read as 0
   * - 0x024
     - SQ_BASE_HI
     - RW
     - 0
     - [31:0] submission ring base bits [63:32]
   * - 0x028
     - SQ_SIZE
     - RW
     - 0
     - [3:0] log2 of the submission ring entry count
   * - 0x02C
     - SQ_TAIL
     - RW
     - 0
     - [15:0] producer index, a write is a doorbell
   * - 0x030
     - SQ_HEAD
     - RO
     - 0
     - [15:0] consumer index
   * - 0x040
     - CQ_BASE_LO
     - RW
     - 0
     - [31:12] completion ring base, bits [11:0] read as 0
   * - 0x044
     - CQ_BASE_HI
     - RW
     - 0
     - [31:0] completion ring base bits [63:32]
   * - 0x048
     - CQ_SIZE
     - RW
     - 0
     - [3:0] log2 of the completion ring entry count
   * - 0x04C
     - CQ_HEAD
     - RW
     - 0
     - [15:0] consumer index written by software
   * - 0x050
     - CQ_TAIL
     - RO
     - 0
     - [15:0] producer index
   * - 0x060
     - IRQ_ADDR_LO
     - RW
     - 0
     - [31:2] interrupt message address, bits [1:0] read as 0
   * - 0x064
     - IRQ_ADDR_HI
     - RW
     - 0
     - [31:0] interrupt message address bits [63:32]
   * - 0x068
     - IRQ_DATA
     - RW
     - 0
     - [31:0] interrupt message data
   * - 0x06C
     - IRQ_CTRL
     - RW
     - 0
     - [0] ENABLE, [15:8] COUNT threshold (0 means 1)
   * - 0x070
     - IRQ_TIMER
     - RW
     - 0
     - [23:0] coalescing time in cycles (0 means no timer)
   * - 0x080
     - CTL_CREDITS
     - RW
     - 0
     - [8:0] control work request credits
   * - 0x084
     - BULK_CREDITS
     - RW
     - 0
     - [8:0] bulk work request credits
   * - 0x088
     - WR_TIMEOUT
     - RW
     - 0
     - [31:0] work request timeout in cycles (0 means none)
   * - 0x08C
     - RUN_TIMEOUT
     - RW
     - 0
     - [31:0] run timeout in cycles (0 means none)
   * - 0x0A0
     - SCRATCH_BASE_LO
     - RW
     - 0
     - [31:7] scratchpad pool base, bits [6:0] read as 0
   * - 0x0A4
     - SCRATCH_BASE_HI
     - RW
     - 0
     - [31:0] scratchpad pool base bits [63:32]
   * - 0x0A8
     - SCRATCH_SLICE
     - RW
     - 0
     - [31:7] bytes of scratchpad per handle, bits [6:0] read as 0
   * - 0x100
     - COMM_INDEX
     - RW
     - 0
     - [5:0] communicator table entry for COMM_CMD
   * - 0x104
     - COMM_SIZE_RANK
     - RW
     - 0
     - [15:0] SIZE, [31:16] LOCAL_RANK
   * - 0x108
     - COMM_BASE
     - RW
     - 0
     - [13:0] rank map BASE, [31] VALID
   * - 0x10C
     - COMM_CMD
     - CMD
     - 0
     - Write [1:0] 1 to write the entry, 2 to read it. Read [0] BUSY.
   * - 0x110
     - RANKMAP_INDEX
     - RW
     - 0
     - [13:0] rank map entry for RANKMAP_CMD
   * - 0x114
     - RANKMAP_PEER
     - RW
     - 0
     - [15:0] transport peer number
   * - 0x118
     - RANKMAP_CMD
     - CMD
     - 0
     - Write [1:0] 1 to write the entry, 2 to read it. Read [0] BUSY.
   * - 0x200
     - COUNTER_SELECT
     - RW
     - 0
     - [2:0] counter number, a write takes a snapshot
   * - 0x204
     - COUNTER_LO
     - RO
     - 0
     - [31:0] snapshot bits [31:0]
   * - 0x208
     - COUNTER_HI
     - RO
     - 0
     - [31:0] snapshot bits [63:32]

Register behaviour
------------------

STATUS.READY is set once the engine has finished clearing its tables after a
reset. STATUS.FATAL is set by the first fatal error and stays set until reset.
STATUS.XPORT_IDLE is set while no work request is outstanding, including
timed-out ones, and reads 0 until READY is set.

CONTROL.ENABLE lets the engine fetch and take commands from the submission
ring. While it is clear, no command is taken and SQ_HEAD does not move.
Commands that were read before you cleared it but not yet taken are held
inside the engine and are taken in ring order once you set it again, so
nothing is dropped and no entry is read twice. Commands already taken run to
completion and their completions are still written. A write of 1 to
CONTROL.CREDIT_LOAD loads CTL_CREDITS and BULK_CREDITS into the transport
interface if STATUS.XPORT_IDLE is set at that moment, and is ignored
otherwise. The credits in use are 0 after reset, so nothing is sent to the
transport until you load them. Credits are described under Credits and tags.

INCARNATION is copied into the upper bits of the generation of every slot
allocated after the write (see Slots and generations).

The communicator table has 64 entries and the rank map 16,384. They are
reached indirectly. To write an entry, set the index and data registers and
write 1 to the command register. To read one, set the index, write 2 and read
the data registers once BUSY is clear. The loader's lookups have priority over
these commands, so BUSY can stay set for a while during a load. A command
written while BUSY is set, or with a value other than 1 or 2, is ignored.
Communicator entries are invalid after reset. Rank map entries hold no defined
value after reset, so you must write every entry that a valid communicator
reaches. The loader resolves ranks to peers when it loads a schedule, so a
later change to either table affects only later loads.

A write to COUNTER_SELECT copies the 64-bit value of the selected counter into
COUNTER_LO and COUNTER_HI, which keep it until the next write. The counters
are 64 bits wide, start at 0 after reset and wrap.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Counter
     - Name
     - Counts
   * - 0
     - COMMANDS
     - Commands taken from the submission ring
   * - 1
     - COMPLETIONS
     - Completion entries that CQ_TAIL has advanced over
   * - 2
     - RUNS_FINISHED
     - Runs that finished without an abort
   * - 3
     - ABORTS
     - Runs that completed ABORTED
   * - 4
     - STALE_DROPS
     - Control messages dropped because a generation did not match
   * - 5
     - UNMATCHED_DROPS
     - SND_RDY, RCV_RDY and ACK messages that matched nothing and were dropped.
       A duplicate of a message already taken, dropped by the conflict checks,
       is not counted
   * - 6
     - WR_TIMEOUTS
     - Work requests that timed out
   * - 7
     - INTERRUPTS
     - Interrupt messages written with an OKAY response

Host rings
==========

Software talks to the engine through a submission ring of 64-byte entries and
a completion ring of 32-byte entries, both in host memory. A ring of SIZE n
has 2^n entries (n from 1 to 15) and starts at a 4 KB aligned base. Entry i of
the submission ring is at SQ_BASE + 64 i and entry i of the completion ring at
CQ_BASE + 32 i. Indices run from 0 to 2^n - 1, and the engine uses only their
low n bits. A ring is empty when head equals tail and full when tail + 1
equals head modulo the entry count, so it holds at most 2^n - 1 entries.

Write the ring registers after a reset and before you first set ENABLE. While
either SIZE is 0 the engine fetches nothing. Ring indices and the completion
phase return to their reset values only on reset, so moving or resizing a
ring needs an engine reset.

Submission
----------

To submit commands, write entries at SQ_TAIL onwards and then write the new
tail to SQ_TAIL. The engine reads entries from SQ_HEAD up to the last tail
written, while ENABLE is set, READY is set and FATAL is clear. A tail written
while a fetch is in progress extends the work, and entries already read are
not read again. An entry must not change until SQ_HEAD has passed it. Moving
the tail backwards is not supported, because the engine would then run every
stale entry between the old and the new tail.

Commands are taken in ring order. A command is taken when the engine starts
it, and SQ_HEAD then points past it. LOAD and UNLOAD run one at a time, and
the engine takes no further command until the LOAD or UNLOAD has completed.
RUN and ABORT are taken at once, so a run does not hold up the ring.

.. list-table:: Submission entry (64 bytes)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - OPCODE
     - 1 LOAD, 2 RUN, 3 UNLOAD, 4 ABORT
   * - [31:16]
     - HANDLE
     - Schedule handle for RUN, UNLOAD and ABORT (0 to 63)
   * - [63:32]
     - COOKIE
     - Returned unchanged in the completion
   * - [127:64]
     - IMAGE_ADDR
     - LOAD only. Address of the schedule image, 128-byte aligned.
   * - [159:128]
     - IMAGE_BYTES
     - LOAD only. Length of the image in bytes.
   * - [163:160]
     - WEIGHT
     - LOAD only. Round-robin weight of the schedule, 0 means 1.
   * - [188:176]
     - LIMIT
     - LOAD only. Outstanding-transfer limit, 0 and values above 4,096
       mean 4,096.

Every other bit is reserved and ignored. Write it as 0.

Completion
----------

Every command produces exactly one completion entry. The engine writes it at
CQ_TAIL with a single write, and several completion writes can be outstanding
at once. The engine takes the write responses of completion entries and
interrupt messages in the order it issued those writes, and a response that
arrives early takes effect only once every earlier write has its response.
CQ_TAIL advances over an entry when its OKAY response is taken, so CQ_TAIL,
counter 1 and the fatal error of a completion or interrupt write follow that
order.

Completions can be written out of ring order, because a RUN completes only
when its run ends. The engine never writes an entry while the ring is full.
Completions then wait inside the engine, in the order they were produced, and
command fetch pauses until you advance CQ_HEAD.

The phase bit is 1 throughout the first pass over the ring and flips each
time CQ_TAIL wraps to 0, so you can find new entries without reading CQ_TAIL.

.. list-table:: Completion entry (32 bytes)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - OPCODE
     - OPCODE of the command
   * - [15:8]
     - STATUS
     - See the status table
   * - [23:16]
     - HANDLE
     - LOAD: the handle it used, or 0 for NO_HANDLE. Other commands:
       bits [23:16] of the command.
   * - [31]
     - PHASE
     - Phase bit
   * - [63:32]
     - COOKIE
     - COOKIE of the command
   * - [71:64]
     - ERROR
     - Error code for LOAD_FAILED and ABORTED, otherwise 0
   * - [127:96]
     - DETAIL
     - Detail of a LOAD_FAILED completion, otherwise 0
   * - [143:128]
     - SQ_HEAD
     - Value of SQ_HEAD when the entry was written

Every other bit is written as 0.

.. list-table:: Completion status
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - The command succeeded, or a run finished
   * - 1
     - BUSY
     - The handle is running or aborting
   * - 2
     - LOAD_FAILED
     - A load check failed, ERROR and DETAIL give the reason
   * - 3
     - ABORTED
     - A run was aborted, ERROR gives the first error
   * - 4
     - BAD_HANDLE
     - The handle is not loaded, or is 64 or above
   * - 5
     - BAD_COMMAND
     - Unknown OPCODE
   * - 6
     - NO_HANDLE
     - LOAD found no free handle and fetched nothing

Commands and handle states
--------------------------

A handle is FREE, LOADED (idle), RUNNING or ABORTING. A LOAD takes the lowest
free handle, fetches and checks the image, and completes OK with the handle
or LOAD_FAILED with the handle freed again. The table gives the outcome of the
other commands by the state of the handle they name. The LOADING state is
never seen by another command, because the ring waits for a LOAD.

.. list-table::
   :header-rows: 1
   :widths: 13 17 25 25 20

   * - Command
     - FREE
     - LOADED
     - RUNNING
     - ABORTING
   * - RUN
     - BAD_HANDLE
     - The run starts (RUNNING). Its completion is OK when every vertex has
       completed, or ABORTED when its abort completes.
     - BUSY
     - BUSY
   * - UNLOAD
     - BAD_HANDLE
     - Frees the handle and its space. OK once the space is free.
     - BUSY
     - BUSY
   * - ABORT
     - BAD_HANDLE
     - OK, nothing to do
     - Starts a host abort (ABORTING) and completes OK at once. The RUN
       completes ABORTED with HOST_ABORT later.
     - OK, the abort in progress keeps its first error

A loaded schedule can be run again as often as you like without a new
LOAD. Messages that slots of the handle's last run still owe, such as a
FIN_ACK held back for control credit, do not hold up an UNLOAD and leave after
it. After a completed abort the handle is LOADED again and can be rerun.

Interrupts
----------

An interrupt is a 4-byte write of IRQ_DATA to IRQ_ADDR on ``m_axi``. A
completion counts as unreported from the first cycle in which CQ_TAIL is past
its entry. While IRQ_CTRL.ENABLE is set, the engine writes one interrupt
message when the number of unreported completions reaches the COUNT threshold,
or when IRQ_TIMER cycles have passed since the first of them, whichever comes
first. The count and the timer then restart. A message therefore reports only
entries whose write responses have been taken. It is one beat at IRQ_ADDR
rounded down to 128 bytes, with the strobes of its four bytes set. While
ENABLE is clear no message is written and the unreported count stays at 0.

The cycle in which the count reaches the threshold or the timer expires is the
due point of a message. Every due point has a message of its own, and messages
are written in the order they fall due. A completion that CQ_TAIL passes in
the cycle of a due point or later counts toward the next message, even if the
message of that due point has not been written yet.

The engine keeps room for a message among its outstanding writes to host
memory, so completion writes that await their write responses do not hold a
message back while no earlier message awaits its own. A driver that sets
IRQ_TIMER expects the message soon after the timer expires, also with a slow
host memory. A message can still wait for the other writes that the engine has
ready for host memory. While the message before it awaits its write response,
a message can also wait until the engine takes the response of the oldest
outstanding write, which can be a completion write issued before the earlier
message.

After a fatal error, due points that have not yet been given a message get
none, and the forced message is the last. After an error response on an
interrupt write, a message of an earlier due point may still be written, and
no later due point gets one.

Note that completions counted after a due point can already be in the ring
when you handle its message, and they count toward a later message. Read the
ring up to the first stale phase bit on every message, and expect a message
that finds no new entry.

Fatal errors
------------

Ring and interrupt traffic belongs to no schedule. An error response on it is
fatal. The engine sets STATUS.FATAL and FATAL_CAUSE, stops fetching commands
and stops writing completions. If interrupts are enabled and the cause is not
an interrupt write error, one interrupt message is written at once. Loaded
schedules keep running, but their completions are not written. Only a reset
clears FATAL.

An error response on a completion write is fatal (cause 2), and CQ_TAIL does
not advance over the entry that failed, so CQ_TAIL points at it.

Commands read from the ring but not yet taken when the error is raised are
never taken, so SQ_HEAD keeps pointing at the first of them. CQ_TAIL and
counter 1 stop at the error. Completion write responses taken after it are
dropped, whether OKAY or not. CQ_TAIL does not advance over their entries,
counter 1 and interrupt coalescing do not count them, and an error among them
does not change FATAL_CAUSE. The forced message is therefore the last
interrupt message until reset. Note that the entries of dropped responses may
already be in host memory with a valid phase bit, so after a fatal error the
valid entries end at CQ_TAIL, not at the first stale phase bit.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cause
     - Meaning
   * - 1
     - Error response on a submission ring read
   * - 2
     - Error response on a completion write
   * - 3
     - Error response on an interrupt message write

Schedule image
==============

A schedule image is a header, a buffer table, a vertex array and an edge
array, placed in host memory at a 128-byte aligned address. Every field is
little-endian, and bit positions count from bit 0 of the first byte of the
structure. Each vertex is one operation and lists its successors as a span of
the edge array. The root is not a vertex. The header gives the root successor
span, which lists the vertices that start the run. The image gives no
dependency counts, since the loader computes each vertex's in-degree from the
edges.

Header
------

The header fills the first 128 bytes. Every field is a 32-bit unsigned word.
Bytes 44 to 127 are reserved and ignored.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [31:0]
     - MAGIC
     - 0x534F444D
   * - [63:32]
     - VERSION
     - 1
   * - [95:64]
     - VERTEX_COUNT
     - Number of vertices, 1 to 16,384
   * - [127:96]
     - EDGE_COUNT
     - Number of edge array entries, root span included, 0 to 65,536
   * - [159:128]
     - BUFFER_COUNT
     - Number of buffer table entries, 0 to 16
   * - [191:160]
     - ROOT_START
     - Start of the root span, must be 0
   * - [223:192]
     - ROOT_COUNT
     - Length of the root span
   * - [255:224]
     - SCRATCH_BYTES
     - Scratchpad size that the schedule needs, a multiple of 128 bytes
   * - [287:256]
     - VERTEX_OFFSET
     - Byte offset of the vertex array, 128-byte aligned
   * - [319:288]
     - EDGE_OFFSET
     - Byte offset of the edge array, 128-byte aligned
   * - [351:320]
     - IMAGE_BYTES
     - Image length, equal to IMAGE_BYTES of the LOAD command

The buffer table starts at byte 128. The arrays may be followed by padding,
and there may be gaps between them, as long as the layout check passes.

Buffer table
------------

.. list-table:: Buffer table entry (16 bytes)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [63:0]
     - ADDR
     - Base address, 128-byte aligned. With SCRATCH it is an offset into the
       schedule's scratchpad region.
   * - [95:64]
     - SIZE
     - Size in bytes
   * - [96]
     - SCRATCH
     - The buffer lies in the scratchpad region of the handle
   * - [97]
     - REMOTE
     - ADDR is an address in the peer's memory

The scratchpad region of handle h starts at SCRATCH_BASE + h x
SCRATCH_SLICE and is SCRATCH_SLICE bytes long. The schedule uses its first
SCRATCH_BYTES bytes.

Vertex records
--------------

.. list-table:: Vertex record (32 bytes)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - OPCODE
     - 0 NOP, 1 SEND, 2 RECV, 3 RECV_REDUCE, 4 PUT, 5 GET, 6 COPY
   * - [6:4]
     - FORMAT
     - Element format of RECV_REDUCE
   * - [10:8]
     - OPERATOR
     - Reduction operator of RECV_REDUCE
   * - [12]
     - SATURATE
     - FP8 saturating mode of RECV_REDUCE, ignored for other formats
   * - [13]
     - ANY_SOURCE
     - Receive from any rank of the communicator
   * - [14]
     - ANY_TAG
     - Receive with any tag
   * - [19:16]
     - BUFFER_A
     - Buffer table index of buffer A
   * - [23:20]
     - BUFFER_B
     - Buffer table index of buffer B
   * - [29:24]
     - COMM
     - Communicator
   * - [47:32]
     - RANK
     - Peer rank in the communicator
   * - [95:64]
     - TAG
     - Message tag
   * - [127:96]
     - LENGTH
     - Transfer length in bytes
   * - [159:128]
     - OFFSET_A
     - Byte offset into buffer A, 128-byte aligned
   * - [191:160]
     - OFFSET_B
     - Byte offset into buffer B, 128-byte aligned
   * - [223:192]
     - SUCC_START
     - Start of the successor span in the edge array
   * - [255:224]
     - SUCC_COUNT
     - Length of the successor span

Bits 7, 11, 15, [31:30] and [63:48] are reserved and ignored.

.. list-table:: Formats
   :header-rows: 1
   :widths: 10 20 15 55

   * - Code
     - Format
     - Element bytes
     - Variant
   * - 0
     - FP32
     - 4
     - COE-A, COE-H
   * - 1
     - BF16
     - 2
     - COE-A
   * - 2
     - FP16
     - 2
     - COE-A
   * - 3
     - FP8 E4M3
     - 1
     - COE-A
   * - 4
     - FP8 E5M2
     - 1
     - COE-A
   * - 5
     - INT32
     - 4
     - COE-A, COE-H
   * - 6
     - FP64
     - 8
     - COE-H
   * - 7
     - INT64
     - 8
     - COE-H

.. list-table:: Operators
   :header-rows: 1
   :widths: 10 15 75

   * - Code
     - Operator
     - Legal in
   * - 0
     - SUM
     - Every format of both variants
   * - 1
     - PROD
     - Every COE-H format
   * - 2
     - MIN
     - Every format of both variants
   * - 3
     - MAX
     - Every format of both variants
   * - 4
     - AND
     - COE-H INT32 and INT64
   * - 5
     - OR
     - COE-H INT32 and INT64
   * - 6
     - XOR
     - COE-H INT32 and INT64

Each opcode uses the buffers in the following table. A local buffer must have
REMOTE clear and a remote buffer must have it set. The address of a buffer
use is the buffer's ADDR (plus the scratchpad region base if SCRATCH is set)
plus the offset of the use.

.. list-table::
   :header-rows: 1
   :widths: 15 25 25 35

   * - Opcode
     - Buffer A
     - Buffer B
     - Action
   * - NOP
     - none
     - none
     - Completes at once
   * - SEND
     - Local source
     - none
     - Rendezvous send of LENGTH bytes to RANK
   * - RECV
     - none
     - Local destination
     - Rendezvous receive of at most LENGTH bytes from RANK
   * - RECV_REDUCE
     - Local operand
     - Local result
     - Receive and combine with the operand element by element
   * - PUT
     - Local source
     - Remote destination
     - One-sided RDMA write to RANK
   * - GET
     - Local destination
     - Remote source
     - One-sided RDMA read from RANK
   * - COPY
     - Local source
     - Local destination
     - Local copy of LENGTH bytes

Buffer A and buffer B of a RECV_REDUCE may be the same memory, which gives an
in-place reduction.

Edge array and span tiling
--------------------------

The edge array is EDGE_COUNT 32-bit entries, each the index of a successor
vertex. The spans must tile the edge array in order. The root span is entries
0 to ROOT_COUNT - 1. The span of vertex 0 starts at ROOT_COUNT, the span of
each later vertex starts where the span of the vertex before it ended, and the
span of the last vertex ends at EDGE_COUNT. Every entry therefore belongs to
exactly one span. A vertex with SUCC_COUNT 0 has an empty span. An edge that
appears twice counts twice in the in-degree of its successor.

Load checks
-----------

The loader reads the image from offset 0 to IMAGE_BYTES in address order.
Each read ends at the next 2 KB address boundary or at the end of the image.
It checks the image as it streams, in this order: the header, the buffer
table entries by index, the vertex records by index, the edge entries by
index, and finally the reached count. The first check that fails decides the
error. Within one item the checks apply in the order of the table. The three
checks of a buffer use run for buffer A first and then for buffer B. Reads may run ahead of
the checks, and after a failure the data of reads already issued is
discarded. A failed load releases everything it took.

DETAIL is 0 for header, fetch and reached-count checks. It is the buffer
index for buffer table checks, the vertex index for vertex checks and the edge
index for edge checks.

.. list-table::
   :header-rows: 1
   :widths: 7 18 15 60

   * - Code
     - Error
     - Item
     - Fails when
   * - 0x03
     - BAD_LAYOUT
     - LOAD
     - IMAGE_ADDR is not 128-byte aligned, or IMAGE_BYTES is below 128.
       This is checked before any read.
   * - 0x01
     - BAD_MAGIC
     - Header
     - MAGIC is wrong
   * - 0x02
     - BAD_VERSION
     - Header
     - VERSION is not 1
   * - 0x03
     - BAD_LAYOUT
     - Header
     - IMAGE_BYTES differs from the LOAD IMAGE_BYTES, an offset is not
       128-byte aligned, VERTEX_OFFSET < 128 + 16 BUFFER_COUNT,
       EDGE_OFFSET < VERTEX_OFFSET + 32 VERTEX_COUNT, or EDGE_OFFSET + 4
       EDGE_COUNT > IMAGE_BYTES. The sums are computed without overflow.
   * - 0x04
     - VERTEX_LIMIT
     - Header
     - VERTEX_COUNT is 0 or above 16,384
   * - 0x05
     - EDGE_LIMIT
     - Header
     - EDGE_COUNT is above 65,536
   * - 0x12
     - BAD_BUFFER
     - Header
     - BUFFER_COUNT is above 16
   * - 0x0A
     - BAD_SPAN
     - Header
     - ROOT_START is not 0, or ROOT_COUNT > EDGE_COUNT
   * - 0x06
     - NO_VERTEX_SPACE
     - Header
     - Fewer free vertex blocks than VERTEX_COUNT / 16, rounded up
   * - 0x07
     - NO_EDGE_SPACE
     - Header
     - Fewer free edge blocks than EDGE_COUNT / 64, rounded up
   * - 0x13
     - NO_SCRATCH
     - Header
     - SCRATCH_BYTES is not a multiple of 128 or exceeds SCRATCH_SLICE
   * - 0x10
     - BAD_ALIGN
     - Buffer entry
     - ADDR is not 128-byte aligned
   * - 0x12
     - BAD_BUFFER
     - Buffer entry
     - SCRATCH and REMOTE are both set
   * - 0x13
     - NO_SCRATCH
     - Buffer entry
     - SCRATCH is set and ADDR + SIZE > SCRATCH_BYTES
   * - 0x0B
     - BAD_OPCODE
     - Vertex
     - OPCODE is above 6, or ANY_SOURCE or ANY_TAG is set on an opcode
       other than RECV and RECV_REDUCE
   * - 0x0E
     - BAD_COMM
     - Vertex
     - SEND, RECV, RECV_REDUCE, PUT or GET whose communicator entry is
       not valid
   * - 0x0F
     - BAD_RANK
     - Vertex
     - The same opcodes, except a receive with ANY_SOURCE, with RANK not
       below SIZE, RANK equal to LOCAL_RANK, or BASE + RANK of 16,384 or
       more
   * - 0x0C
     - BAD_FORMAT
     - Vertex
     - RECV_REDUCE whose FORMAT is not a format of the variant
   * - 0x0D
     - BAD_OPERATOR
     - Vertex
     - RECV_REDUCE whose OPERATOR is not legal for FORMAT in the variant
   * - 0x11
     - BAD_LENGTH
     - Vertex
     - RECV_REDUCE whose LENGTH is not a multiple of the element size
   * - 0x12
     - BAD_BUFFER
     - Vertex, per buffer use
     - The index is not below BUFFER_COUNT, or the REMOTE flag is not
       what the use needs
   * - 0x10
     - BAD_ALIGN
     - Vertex, per buffer use
     - The offset is not 128-byte aligned
   * - 0x11
     - BAD_LENGTH
     - Vertex, per buffer use
     - LENGTH is 0, or offset + LENGTH > SIZE
   * - 0x0A
     - BAD_SPAN
     - Vertex
     - SUCC_START is not the end of the previous span, or SUCC_START +
       SUCC_COUNT > EDGE_COUNT. After the last vertex, the end of its
       span is not EDGE_COUNT (DETAIL is VERTEX_COUNT - 1).
   * - 0x08
     - BAD_SUCCESSOR
     - Edge
     - The entry is VERTEX_COUNT or more
   * - 0x09
     - SELF_EDGE
     - Edge
     - The entry lies in the span of vertex v and equals v
   * - 0x14
     - UNREACHED
     - End
     - Some vertex has in-degree 0, because no edge names it
   * - 0x15
     - FETCH
     - Any read
     - A read of the image had an error response. This wins over any
       check on an item that starts at or after the start of that read.

The loader does not look for cycles. A run of a graph with a cycle never
finishes, and its run timeout aborts it.

Vertex space is allocated in blocks of 16 vertices and edge space in blocks of
64 edges. Each pool has 1,088 blocks, so every set of loaded schedules whose
totals stay within 16,384 vertices and 65,536 edges fits, whatever their
sizes.

Execution
=========

A vertex is released when every edge that names it has been counted. The
edges of the root span are counted when the run starts, and the edges in the
span of a vertex when that vertex completes. Each vertex is released exactly
once per run. The run finishes
when every vertex has completed. A vertex completes as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Opcode
     - Completes when
   * - NOP
     - It is released
   * - SEND
     - The FIN for it arrives
   * - RECV, RECV_REDUCE
     - The FIN_ACK for it arrives, after every write of its data has its
       write response
   * - PUT
     - The completion of its RDMA write arrives with OK status
   * - GET
     - Every piece has been read and written, with its write response
   * - COPY
     - Every write of the copy has its write response

Because a vertex completes only after its writes have been acknowledged, a
successor always reads what its predecessors wrote. Operations with no
dependency path between them may run in any order and at the same time. If
they touch the same memory, the result is free.

Released operations of different schedules share the engine by weighted
round-robin, using the WEIGHT of each LOAD (see Dispatch order). A schedule
never has more than LIMIT transfers (sends, receives, PUTs, GETs and copies)
outstanding. Note that a LIMIT below the concurrency that a schedule needs
to make progress can stall it, for example when a send waits for a receive
that is not yet posted because the limit is reached. The run timeout then
aborts the run.

A SEND, RECV and RECV_REDUCE each hold one protocol slot from the time they
start until they are freed. There are 4,096 send slots and 4,096 receive
slots. An operation that finds no free slot waits until one is freed.

Up to 512 posted receives with ANY_SOURCE or ANY_TAG can wait for a message
at once, across all schedules. Receives with a specific source and tag use
the same space when more distinct envelopes meet in the engine's hashed
tables than those hold. A receive that finds this space full waits until a
receive leaves it, and receives of other schedules are posted meanwhile.

Dispatch order
--------------

A released operation waits in a ready queue of its schedule and class until
the dispatcher picks it and hands it to its engine. There are five classes,
each with a queue per schedule and an order of its own: SEND, RECV (RECV
and RECV_REDUCE), RDMA (PUT and GET), COPY and NOP. A queue gives its
operations in release order. A receive that the receive engine hands back,
because it cannot be posted yet, goes ahead of the rest of its schedule's
RECV queue, and several handed-back receives of one schedule go out again
in the reverse order of their return.

The dispatcher makes at most one pick per cycle over all classes. In each
cycle it serves the first class after the class it served last, in the
order SEND, RECV, RDMA, COPY, NOP, that has a pick to make and room for one
more operation. Each class holds up to 8 operations that its engine has not
yet taken, counting picks still in the dispatcher.

Within a class, schedules take turns by weighted round-robin in rounds. The
weight W of a schedule is its WEIGHT, with 0 counting as 1. A schedule is
ready in a class when its queue of that class holds an operation, it is not
aborting, and, in every class but NOP, it has fewer than LIMIT transfers
outstanding. A ready schedule is busy in a class from a pick of it in that
class until the pick has read the queue's next operation. That is the 3
cycles after the pick, and up to 5 when the pick took the queue's last
operation and another was released into the queue in the meantime. A queue
therefore gives at most one operation in 4 cycles. The pick runs as follows
in every class:

1. Each schedule has a credit in the class, loaded with its W at the start
   of a round.
2. A pick takes the first schedule after the one last picked in the class,
   in increasing handle order and wrapping from 63 to 0, that is ready, is
   not busy and has credit left. The pick takes one credit from it.
3. When no ready schedule has credit left, whether it is busy or not, a new
   round starts. Every schedule's credit in the class is loaded with its W,
   and the pick follows rule 2.
4. In a cycle in which every ready schedule with credit is busy, the class
   makes no pick, even when a ready schedule without credit is not busy.

After reset every credit is empty and the last schedule picked is 63, so
the first pick of a class starts a round and takes the lowest ready handle.
A new WEIGHT takes
effect at the next round of each class. A pick counts against the LIMIT of
its schedule from the pick on, and a pick that is dropped because its
schedule aborts keeps the credit it took.

The order of picks in a class is the order in which its engine receives
the operations. The orders of different classes are independent of each
other, so the order between operations of different classes is free.

The rounds give the following guarantees, on which a test can rely. They
refer to a set of schedules that stay ready in one class throughout a
window of picks, while no other schedule is ready in that class.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Guarantee
   * - Share
     - Every round gives each schedule of the set exactly W picks. Over a
       window of n picks of the class, a schedule of weight W takes
       n x W / S picks, where S is the sum of the weights of the set, to
       within 2 x W.
   * - Longest wait
     - Between two picks of a schedule, and from the cycle in which it
       becomes ready to its first pick, the class picks other schedules at
       most 2 x (S - W) times. In the RECV class this holds while no
       receive is handed back, because a hand-back holds the RECV picks of
       schedules with handed-back receives for a cycle.
   * - Rate
     - The class makes a pick in every cycle in which it has room and no
       other class is served, while four or more schedules of the set have
       credit left and at least two operations queued. With equal weights and four or more schedules, a
       class that is the only one with work and whose engine takes an
       operation every cycle therefore gives one operation per cycle. A
       schedule of the largest weight Wmax takes at most one pick in 4
       cycles, so with unequal weights the class gives at most
       S / (4 x Wmax) operations per cycle over many rounds, 19 in 32
       cycles for weights of 8, 1, 1, 1 and 8.

Rule 4 keeps the shares at the weights while a schedule of large weight is
busy, at the cost of idle cycles. When the picks of a class are at least 6
cycles apart, no schedule is ever busy at a pick, and the order follows from
rules 1 to 3 alone. A schedule that stops being ready between two cycles,
for example because a pick in another class takes its last place under
LIMIT, can cost its class one cycle without a pick.

Transport
=========

Work requests
-------------

.. list-table:: Work request (256 bits, m_axis_wr)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - OPCODE
     - 1 SEND_INLINE, 2 RDMA_READ, 3 RDMA_WRITE
   * - [15:8]
     - TAG
     - Work request tag, returned in the completion and in
       ``s_axis_rxd_tuser``
   * - [31:16]
     - PEER
     - Transport peer number of the remote side
   * - [63:32]
     - LENGTH
     - Bytes. 64 for SEND_INLINE.
   * - [127:64]
     - LOCAL_ADDR
     - Local source of an RDMA_WRITE, or local destination of an RDMA_READ
       (for information only), 0 for SEND_INLINE
   * - [191:128]
     - REMOTE_ADDR
     - Address in the peer's memory, 0 for SEND_INLINE

Bits [255:192] are 0. A SEND_INLINE carries one control message, whose
payload is the paired beat on ``m_axis_ctl``. An RDMA_WRITE is read from local
memory by the transport itself. An RDMA_READ returns its data on
``s_axis_rxd``, and the engine writes it to memory.

Each RDMA read is at most 2 KB long and never crosses a 2 KB boundary of its
local destination. A receive, or a GET, splits its local range at every
2 KB-aligned address and issues one RDMA read per piece, at the matching
offset of the remote address. A RECV_REDUCE also splits at every 2 KB-aligned
address of its operand buffer (ADDR_A), so a piece never crosses a 2 KB
boundary of either buffer. A PUT is one RDMA_WRITE of its whole LENGTH.

.. list-table:: Completion (256 bits, s_axis_cpl)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - OPCODE
     - OPCODE of the work request
   * - [15:8]
     - TAG
     - TAG of the work request
   * - [23:16]
     - STATUS
     - 0 OK, any other value is a transport error

Other completion bits are ignored. A completion whose tag is not outstanding
is dropped. The engine accepts a completion in every cycle after READY.

Credits and tags
----------------

The 256 work request tags are split into two pools. Tags 0 to 63 are the
control pool and carry SEND_INLINE work requests. Tags 64 to 255 are the bulk
pool and carry RDMA reads and writes. A tag is outstanding from the
acceptance of its work request until its completion is accepted, and it is
never reused while outstanding.

The engine sends a work request only while it holds a credit of its class.
The control credit count is the smaller of CTL_CREDITS and 64, and the bulk
credit count the smaller of BULK_CREDITS and 192, both taken at the last
CREDIT_LOAD. A completion returns the credit of its class. Because each class
is limited to its own pool, bulk reads can never take the tags that control
messages need. Control work requests go ahead of bulk ones when both are
ready.

Timeouts
--------

If WR_TIMEOUT is not 0, a work request still outstanding WR_TIMEOUT cycles
after its acceptance is declared timed out at some point between WR_TIMEOUT
and WR_TIMEOUT + 512 cycles after its acceptance. Its schedule is aborted with
WR_TIMEOUT and counter 6 increments. The tag stays outstanding. Any data beats
and the completion that arrive for it later are accepted and discarded, and
only that completion frees the tag and returns the credit.

If RUN_TIMEOUT is not 0, a run still going RUN_TIMEOUT cycles after it
started is aborted with RUN_TIMEOUT at some point between RUN_TIMEOUT and
RUN_TIMEOUT + 256 cycles after its start.

Receive data
------------

The transport must deliver RDMA read responses on ``s_axis_rxd`` as follows.

* Every beat carries the tag of its work request in ``s_axis_rxd_tuser``.
* A response of LENGTH bytes is exactly LENGTH / 128 beats, rounded up. Beat
  k holds bytes 128 k to 128 k + 127 of the piece, and bytes past LENGTH in
  the last beat are ignored.
* The beats of one response are contiguous, with no beat of another response
  between its first and its last. Responses of different reads may come in
  any order.
* ``s_axis_rxd_tlast`` is set on the last beat of a response and on no other.
* The completion of an RDMA read comes after its last beat. A read that
  completes with an error may have delivered all its beats or none.

The engine relies on these rules and does not check them.

The engine decides whether to take the first beat of a response from its
``s_axis_rxd_tuser`` in the cycle that it is offered, so ``s_axis_rxd_tready``
can depend on the tag of the waiting beat. It holds the first beat of a
RECV_REDUCE response until the operand of the whole piece has been read from
memory. A receive whose first pieces had their operands read when it was
posted also holds the responses of those pieces until the operand of its first
later piece has been read. Such a hold ends early when no piece of the
receive can be issued for 32 cycles, for lack of a buffer chunk or a bulk
credit. Every wait for an operand therefore falls before the first beat of a
response. After the first beat, and for plain receives and GETs, the engine
may still hold ``s_axis_rxd_tready`` low while the write channel is
back-pressured and for a few cycles of its own, but never for an operand.

The first beat of a response is taken without waiting for its operand when
the tag has timed out, when the tag is not outstanding, when the operand read
of the piece failed, or when the schedule is aborting. Beats of a timed-out
work request, of a tag that is not outstanding or of an aborting schedule are
accepted and discarded. Beats whose operand read failed are accepted and no
byte of them is written.

The engine judges the first beat of a response before it raises
``s_axis_rxd_tready`` for it, and it never takes a beat into a buffer ahead
of that judgment. Whether the response is kept or discarded is decided from
the state of its tag in the cycle after the handshake of its first beat, and
the decision holds for every beat of the response. A timeout or an abort
that takes effect by that cycle discards the response. A completion for the
read accepted in that cycle, which you may send right after a one-beat
response, does not change the decision, and the tag is not reused before
the response has been judged.

Control messages
================

Every control message is 512 bits. Fields that a message type does not use
are 0, and so are bits 7, [31:14], [111:108], [127:124], [143:140],
[159:156] and [511:256].

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - TYPE
     - 1 SND_RDY, 2 RCV_RDY, 3 ACK, 4 FIN, 5 FIN_ACK, 6 RCV_CANCEL
   * - [4]
     - WILDCARD
     - RCV_RDY of a receive with ANY_SOURCE or ANY_TAG
   * - [5]
     - ANY_SOURCE
     - RCV_RDY of a receive with ANY_SOURCE
   * - [6]
     - ANY_TAG
     - RCV_RDY of a receive with ANY_TAG
   * - [13:8]
     - COMM
     - Communicator
   * - [47:32]
     - SRC_RANK
     - Rank of the sending side of the transfer
   * - [63:48]
     - DST_RANK
     - Rank of the receiving side of the transfer
   * - [95:64]
     - TAG
     - Message tag
   * - [107:96]
     - SND_SLOT
     - Send slot
   * - [123:112]
     - SND_GEN
     - Generation of the send slot
   * - [139:128]
     - RCV_SLOT
     - Receive slot
   * - [155:144]
     - RCV_GEN
     - Generation of the receive slot
   * - [191:160]
     - LENGTH
     - Send length in bytes
   * - [255:192]
     - ADDR
     - Address of the send buffer in the sender's memory

The envelope is COMM, SRC_RANK, DST_RANK and TAG. A communicator must have the
same number on every member. The next table lists the fields that each type
carries.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Type
     - From
     - Fields
   * - SND_RDY
     - Sender
     - Envelope of the send (SRC_RANK is the sender's LOCAL_RANK, DST_RANK
       the send's RANK), SND_SLOT, SND_GEN, LENGTH, ADDR
   * - RCV_RDY
     - Receiver
     - COMM, SRC_RANK (the receive's RANK), DST_RANK (the receiver's
       LOCAL_RANK), TAG, RCV_SLOT, RCV_GEN and the three flags. With
       ANY_SOURCE, SRC_RANK is the rank the copy is sent to. With ANY_TAG,
       TAG is 0.
   * - ACK
     - Sender
     - Envelope of the send, both slots and generations, LENGTH, ADDR
   * - FIN
     - Receiver
     - Envelope of the matched send, both slots and generations
   * - FIN_ACK
     - Sender
     - Envelope of the send, both slots and generations
   * - RCV_CANCEL
     - Receiver
     - RCV_SLOT and RCV_GEN of a receive whose RCV_RDY left and which will
       not take an answer to it (a posted receive that aborts, or an
       ANY_SOURCE receive that starts)

A message of any other TYPE is dropped.

Slots and generations
---------------------

A slot number is 12 bits (0 to 4,095) and a generation is 12 bits. The upper
4 bits of a generation are the INCARNATION value at the time the slot was
allocated. The lower 8 bits count reuses of the slot. Their value at the first
use after a reset is not specified, and each later use of the same slot
carries the previous value plus one, modulo 256. Slot numbers are allocated
in no specified order, so a reference model treats them as opaque names
that the peer echoes.

A message that names one of the engine's own slots is checked against that
slot. A FIN_ACK names a receive slot and a FIN names a send slot. If the
slot is free, or its generation differs from the one in the message, the
message is dropped and counter 4 increments. The receive slot in an ACK is
only a hint and is not checked.

Normal exchange
---------------

A send and a receive meet as follows.

#. A started SEND takes a send slot and sends SND_RDY to the peer of its RANK.
   It is then unmatched.
#. A started RECV or RECV_REDUCE takes a receive slot, is posted to the
   matcher and sends RCV_RDY. A receive with a specific source and tag sends
   it to that source. A receive with ANY_SOURCE sends a copy to every other
   member of the communicator. A receive with ANY_TAG and a specific source
   sends it to that source only.
#. A receiver that gets SND_RDY or ACK first runs the conflict checks, then
   looks for the earliest posted receive that the envelope matches. If there
   is one, that receive is matched and its transfer starts. Otherwise the
   message is dropped, counter 5 increments and nothing is kept.
#. A sender that gets a specific RCV_RDY looks for its earliest posted
   unmatched send with a matching envelope. If there is one, the send is
   matched to the receive slot and answers with ACK. A wildcard RCV_RDY is
   answered by sending SND_RDY again for the earliest matching unmatched
   send, never by ACK, so that the receiver makes the choice. A RCV_RDY that
   finds no send is dropped and counter 5 increments.
#. The receive reads the data with RDMA reads and writes it, reduced if it
   is a RECV_REDUCE, to its destination. When every piece has completed and
   every write has its write response, it sends FIN to the peer whose SND_RDY
   or ACK started it.
#. The sender completes the send on FIN, answers with FIN_ACK and frees its
   slot once the FIN_ACK has left.
#. The receiver completes the receive on FIN_ACK and frees its slot.

A message matches a receive when COMM is equal, SRC_RANK equals the receive's
RANK or the receive has ANY_SOURCE, and TAG equals the receive's TAG or the
receive has ANY_TAG. DST_RANK is not checked. Every SND_RDY, also one that
answers a wildcard RCV_RDY, goes to the peer of the send's RANK. ACK and
FIN_ACK go to the peer given by ``s_axis_ctl_tuser`` of the message they
answer.

If the sender's LENGTH is not above the receive's LENGTH, the receive moves
exactly the sender's LENGTH bytes and leaves the rest of its destination
unchanged. A sender LENGTH above the receive LENGTH, or for a RECV_REDUCE a
sender LENGTH that is not a multiple of the element size, moves no data. The
receiver still sends FIN, so the send completes normally, and the receiving
schedule is aborted with TRUNCATED.

Every reply or announcement that the engine owes is recorded against its slot
and sent when control credit allows. A slot that owes a message is not freed
until the message has left. When a FIN arrives for a send, any SND_RDY or ACK
that the send still owes is cancelled. When a receive starts its transfer,
any RCV_RDY that it still owes is cancelled. Without this rule an
announcement that leaves after the transfer has started could get the send
matched a second time.

The copies of an ANY_SOURCE receive leave one at a time as control credit
allows, in no specified order. When the receive starts, the copies that have
not left are cancelled, and every other rank that got a copy is sent a
RCV_CANCEL. The rank whose SND_RDY or ACK started the receive gets no
RCV_CANCEL, because the FIN reaches it. A sender that took a copy may hold a
send matched to the receive, and the RCV_CANCEL returns that send to
unmatched so that it is announced again.

Protocol rules
--------------

The rules in this section were fixed with the message-level protocol model
(``make model``, ``dv/protocol/rendezvous.m``). They extend the conflict
checks of the collective offload unit thesis, section 3.7.3. The engine records
every reply or announcement as pending work, one entry per slot and message
type, and the entries leave in any order when control credit allows. Every
rule below holds whatever that order is.

A send slot is free, unmatched, matched (it answered a RCV_RDY and holds that
receive slot and generation) or done (its FIN arrived and FIN_ACK is owed). A
receive slot is free, posted, started, waiting for FIN_ACK, or closing (it
owes a RCV_CANCEL after its FIN_ACK arrived or after its abort). A slot's
generation advances when the slot is freed, and a message that names a free
slot is dropped whatever its generation.

The sender follows these rules.

#. A posted send records SND_RDY.
#. A RCV_RDY is answered by the earliest unmatched send whose envelope the
   request accepts. That send becomes matched to the receive slot and
   generation of the request and keeps the request's flags. A specific
   RCV_RDY is answered with ACK and a wildcard RCV_RDY with a new SND_RDY. A
   RCV_RDY that no unmatched send accepts is dropped.
#. A FIN that names send slot S and receive slot R is handled in this order.
   First, every other send matched to R at the FIN's receive generation is
   restarted: it becomes unmatched, any ACK it owes is cancelled and it
   records SND_RDY. Second, if S is live at the FIN's send generation, S is
   done, any SND_RDY or ACK it owes is cancelled and FIN_ACK is recorded. This
   holds even when S was unmatched or matched to another receive, because the
   receiver has read its data. Third, if S was matched to a receive R' other
   than R, the request of R' was never served, so it is answered again as in
   rule 2 with the flags that S kept. A FIN at another send generation runs
   only the first step and gets no FIN_ACK.
#. A RCV_CANCEL from peer P that names receive slot R and generation G
   restarts every send matched to R at G of peer P, as in the first step of
   rule 3. A restarted send becomes unmatched, any ACK it owes is cancelled
   and it records SND_RDY (one entry, so a SND_RDY that it already owes is
   not sent twice). A RCV_CANCEL that names no matched send is dropped, and no
   counter increments.
#. A done send is freed when its FIN_ACK has left.

The receiver follows these rules.

#. A posted receive enters the matcher and records RCV_RDY, with WILDCARD set
   when the receive has ANY_SOURCE or ANY_TAG.
#. SND_RDY and ACK from one peer are handled in arrival order. The started
   transfers, and the messages still in the engine's own pipeline, are checked
   first by peer, send slot and send generation. A hit is a duplicate and is
   dropped before the matcher is asked, so a duplicate never removes a
   receive. A message that passes starts the earliest-posted eligible receive.
   The receive slot named by an ACK is only a hint.
#. A receive that starts cancels any RCV_RDY it still owes. An ANY_SOURCE
   receive also records RCV_CANCEL, with its own RCV_SLOT and RCV_GEN, for
   every rank whose copy has left, except the rank whose SND_RDY or ACK started
   it. FIN and these RCV_CANCELs leave in any order.
#. FIN is recorded when every RDMA read of the transfer has completed and
   every write of its data has its write response.
#. A FIN_ACK at the slot's generation completes the receive. The slot is
   freed when no RCV_CANCEL is owed, and otherwise when the last one has
   left.

A slot of an aborting schedule is handled as follows. The slot never waits
for FIN or FIN_ACK, and its generation advances when it is freed, so a late
message from the peer is dropped.

* An aborting send cancels any SND_RDY or ACK it owes and is freed once an owed
  FIN_ACK has left. If it was matched, the request it held is answered again by
  another unmatched send as in sender rule 3.
* An aborting posted receive leaves the matcher, and any RCV_RDY or copy it
  still owes is cancelled. If no RCV_RDY or copy has left, the slot is freed
  at once. Otherwise the slot owes a RCV_CANCEL to every rank that got one
  and is freed when the last RCV_CANCEL has left.
* An aborting started receive waits for its RDMA reads to end, records FIN
  and is freed when the FIN and any RCV_CANCEL it owes have left. A FIN_ACK
  that reaches it after the FIN has left is dropped and counter 4
  increments, as if the slot were free.

A receive whose send was aborted after the transfer started never gets
FIN_ACK. It ends when the run timeout of its own schedule aborts it.

Reduction numerics
==================

A RECV_REDUCE combines every received element with the element at the same
byte position of its operand, and writes the result to the same position of
its result buffer. A beat holds 128 one-byte, 64 two-byte, 32 four-byte or 16
eight-byte elements, and element i occupies bytes i x size to
(i + 1) x size - 1, little-endian. Every operator in use is commutative, so
the order of the two inputs does not matter.

COE-A
-----

Every floating-point element is converted to FP32, which is exact, combined
in FP32 and converted back to its own format. FP32 operations and every
conversion round to nearest, ties to even. Subnormal inputs and results are
kept and never flushed to zero. A reference model therefore computes SUM as
``convert(fp32(a) + fp32(b))`` with a single FP32 addition. For FP32 elements
the conversion is the identity.

Conversion to BF16 and FP16 follows IEEE 754. A result too large for the
format becomes infinity of its sign. The SATURATE bit has no effect on these
formats.

Conversion to FP8 depends on SATURATE, as the next table shows. The largest
finite value is 448 in E4M3 and 57,344 in E5M2. E4M3 has no infinity.

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 17 17

   * - FP32 result
     - E4M3
     - E4M3 saturating
     - E5M2
     - E5M2 saturating
   * - Finite, magnitude rounds above the largest finite value
     - NaN
     - Largest finite value, with the sign of the result
     - Infinity, with the sign of the result
     - Largest finite value, with the sign of the result
   * - Infinity
     - NaN
     - NaN
     - Infinity
     - Infinity
   * - NaN
     - NaN
     - NaN
     - NaN
     - NaN

"Rounds above" means that rounding to nearest even with an unbounded
exponent range gives a magnitude above the largest finite value. An E4M3
magnitude of exactly 464 therefore rounds to 448, and in E5M2 a magnitude of
61,440 rounds to infinity. An infinite result can only come from an infinite
E5M2 input, because the sum of two finite FP8 values is always finite in
FP32. In saturating mode an input infinity therefore stays infinity in E5M2.

INT32 elements are combined as signed 32-bit integers without going through
FP32.

COE-H
-----

FP64 and FP32 elements are combined in their own format with IEEE 754
arithmetic, rounding to nearest even, with subnormals kept. INT32 and INT64
elements are combined as signed integers. The SATURATE bit has no effect.

Special values
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Result
   * - A NaN result of SUM or PROD, or MIN and MAX with two NaN inputs
     - The canonical quiet NaN of the destination format, positive, whatever
       the input payloads. FP64 0x7FF8000000000000, FP32 0x7FC00000, BF16
       0x7FC0, FP16 0x7E00, E4M3 0x7F, E5M2 0x7E.
   * - MIN or MAX with exactly one NaN input
     - The other input (IEEE 754-2019 minimumNumber and maximumNumber),
       signalling or quiet NaN alike
   * - MIN or MAX of -0 and +0
     - -0 is less than +0, so MIN gives -0 and MAX gives +0
   * - MIN or MAX of finite or infinite inputs
     - One of the inputs, bit for bit
   * - Integer SUM and PROD
     - The low 32 or 64 bits of the exact result (wrap modulo 2^32 or 2^64)
   * - Integer MIN and MAX
     - Signed comparison
   * - AND, OR, XOR
     - Bitwise

Errors and abort
================

An error in a run aborts only the schedule that owns it. The first error of a
run decides the ERROR code of its ABORTED completion.

Every work request, AXI transaction and protocol slot belongs to the run whose
operation issued it, and an error is charged to that run alone. An error is
dropped, with no other effect, when its schedule is not running or when it
belongs to an earlier run of the same handle, which includes the runs of a
schedule unloaded from it. For example, when the completion of a FIN or
FIN_ACK of run k comes back with an error, or its work request times out,
while run k + 1 of the same handle is running, run k + 1 is not aborted.
Counter 6 still counts such a timeout, and the tag stays outstanding until its
completion arrives (see Timeouts).

A work request takes its run from the operation that owes it, as the next
table shows. A SEND, RECV or RECV_REDUCE takes the current run of its schedule
when the engine takes it from the dispatcher, and every message and read of
its slot carries that run, however long it waits for control credit. A reply
to a peer (ACK or FIN_ACK) has no run of its own and is numbered with the run
of the send slot that sends it. The engine sends no control message that no
slot owes. A FIN_ACK, or a RCV_CANCEL of an ANY_SOURCE receive that completed
before its cancels left, can therefore leave while run k + 1 is running and
still belong to run k.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Work request
     - Run
   * - SND_RDY, ACK and FIN_ACK of a send slot
     - The run of its SEND
   * - RCV_RDY and its ANY_SOURCE copies, FIN and RCV_CANCEL of a receive
       slot, and the RDMA reads of its transfer
     - The run of its RECV or RECV_REDUCE
   * - RDMA reads and writes of a PUT or GET
     - The run current when the engine takes the operation from the
       dispatcher

The engine tells runs apart by a run number kept per handle modulo 256. An
error of a request issued 256 runs (or a multiple of 256 runs) before the
current run of its handle is therefore charged to the current run.

.. list-table::
   :header-rows: 1
   :widths: 7 18 75

   * - Code
     - Error
     - Raised by
   * - 0x20
     - AXI_READ
     - An error response on an operand or copy read
   * - 0x21
     - AXI_WRITE
     - An error response on a write of received data, a result or a copy
   * - 0x22
     - TRANSPORT
     - A completion with a status other than OK
   * - 0x23
     - WR_TIMEOUT
     - A work request timeout
   * - 0x24
     - RUN_TIMEOUT
     - The run timeout
   * - 0x25
     - INDEX_FULL
     - An insert into a hashed protocol index found no room
   * - 0x26
     - HOST_ABORT
     - An ABORT command
   * - 0x27
     - TRUNCATED
     - A matched send longer than the receive (see Normal exchange)

While a schedule aborts, the engine releases none of its vertices, hands out
none of its operations, frees its idle slots and discards its received data
beats. Transfers already started and outstanding reads and writes finish or
time out. The abort completes when the schedule has no slot, work request
(timed-out ones included), AXI transaction, reserved operand space, queued
completion or handed-out operation left. The RUN then completes ABORTED, the
handle returns to LOADED, and counter 3 increments. Memory that the aborted
run was writing holds no defined value.

The ABORT completes before the abort has reached the schedule's posted
receives, so their RCV_RDY and ANY_SOURCE copies can still leave after it.
Every rank that got one is sent a RCV_CANCEL.

Sends with one envelope share a single entry of the engine's hashed index of
unmatched sends, so any number of them fits. INDEX_FULL is raised only when
more distinct keys collide in one place than the index holds, as described
under Hashed indexes.

Hashed indexes
==============

The send and receive engines keep four hashed indexes of protocol state. Each
index has two banks of 1,024 sets with 4 ways each, and a stash of 8 entries
shared by all its sets. A key can be held in set h0 of bank 0, in set h1 of
bank 1, or in the stash. The four indexes are separate, so keys of one never
take room in another. The table gives each key, with its first field in the
most significant bits, and the time it is held.

.. list-table::
   :header-rows: 1
   :widths: 16 34 8 42

   * - Index
     - Key fields (bits)
     - Width
     - Held while
   * - Send, envelope
     - COMM (6), RANK (16), TAG (32)
     - 54
     - At least one send with this envelope is unmatched. RANK is the send's
       RANK, which its SND_RDY carries as DST_RANK.
   * - Send, peer
     - COMM (6), PEER (16)
     - 22
     - At least one send to this peer in this communicator is unmatched.
       PEER is the transport peer number that the rank map gives for the
       send's RANK.
   * - Send, matched
     - PEER (16), RCV_SLOT (12)
     - 28
     - At least one send is matched to this receive slot of this peer. PEER
       is the peer that sent the RCV_RDY (its ``s_axis_ctl_tuser``).
   * - Receive, started
     - PEER (16), SND_SLOT (12), SND_GEN (12)
     - 40
     - A receive has started on a SND_RDY or ACK with this send slot and
       generation from this peer, until its FIN_ACK arrives or its abort
       frees the slot. PEER is the ``s_axis_ctl_tuser`` of that message.

The set numbers of a key K of w bits are computed as follows. Let m be w
rounded up to a multiple of 4, and read K as an m-bit number with zeros above
bit w - 1. S(x) replaces every 4-bit nibble n of x by SBOX[n], where SBOX is
(0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1,
0x2). A round is R(x) = S(x) XOR rotl(S(x), a) XOR rotl(S(x), c), with
rotations left within m bits. Two rounds give M = R(R(K)). M is cut into
10-bit chunks from bit 0 upwards, the last one padded with zeros, and chunk j
is rotated left within 10 bits by (j x s) mod 10. The XOR of the rotated
chunks is the set number.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Set
     - Bank
     - a
     - c
     - s
   * - h0
     - 0
     - 5 mod m
     - 17 mod m
     - 3
   * - h1
     - 1
     - 11 mod m
     - 29 mod m
     - 7

In Python, with ``a`` and ``c`` already reduced modulo m::

    SBOX = [0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD,
            0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2]

    def set_number(key, w, a, c, s):
        m = -(-w // 4) * 4
        mask = (1 << m) - 1
        rotl = lambda x, r: ((x << r) | (x >> (m - r))) & mask
        x = key
        for _ in range(2):
            x = sum(SBOX[(x >> i) & 0xF] << i for i in range(0, m, 4))
            x = x ^ rotl(x, a) ^ rotl(x, c)
        h = 0
        for j, i in enumerate(range(0, m, 10)):
            chunk, r = (x >> i) & 0x3FF, (j * s) % 10
            h ^= ((chunk << r) | (chunk >> (10 - r))) & 0x3FF
        return h

.. list-table:: Reference values
   :header-rows: 1
   :widths: 25 45 15 15

   * - Width w
     - Key
     - h0
     - h1
   * - 54
     - 0x5000300001234 (COMM 5, RANK 3, TAG 0x1234)
     - 677
     - 535
   * - 22
     - 0x50002 (COMM 5, PEER 2)
     - 754
     - 753
   * - 28
     - 0x2007 (PEER 2, RCV_SLOT 7)
     - 522
     - 374
   * - 40
     - 0x2007101 (PEER 2, SND_SLOT 7, SND_GEN 0x101)
     - 607
     - 816

A key that is not held is placed in the set, of its two, that has fewer
valid ways, in bank 0 when both have the same number. If both sets are full,
it takes the lowest free stash entry. If the stash is full as well, the
insert fails and the operation that made it raises INDEX_FULL for its own
schedule (the send that is posted or restarted, the send that a RCV_RDY
matches, or the receive that starts). When a key leaves a way, the lowest
stash entry whose key has that set in that bank moves into the way.

For example, 17 distinct keys with the same h0 and the same h1, inserted into
an index that holds no other key with either set and has an empty stash, fill
both sets with 8 keys and the stash with 8, and the seventeenth raises
INDEX_FULL.

Reset
=====

There is one clock domain, so a reset covers the whole engine.

* Asserting ``rst_n`` clears all control state at once. Every valid and ready
  output is low while ``rst_n`` is low.
* The release of ``rst_n`` is synchronized inside the engine. ``s_axil`` is
  served from the first cycle after the synchronized release, which comes two
  clock edges after ``rst_n`` rises.
* After the release the engine clears the valid bits of its RAM-resident
  tables, which takes up to 4,096 cycles. Until it has finished, STATUS.READY
  is 0, every stream ready output and valid output is low and no ``m_axi``
  request is issued. No RAM content is relied on.
* Every register returns to its reset value, every handle is FREE, the
  counters are 0 and the credits in use are 0.

Requests outstanding at the time of a reset are lost. You must make the
transport and the memory system flush every request that was outstanding
before the reset, so that no completion, data beat, read response or write
response from before the reset reaches the engine afterwards. You must also
write INCARNATION with a value different from the one in use before the
reset, before you set ENABLE. Messages from peers that still name slots of
the earlier incarnation then fail the generation check and are dropped. A
peer whose transfer with the reset engine is lost is aborted by its own
timeouts.

Concurrent requests
===================

The table gives the outcome wherever two requests meet on one address, slot,
handle or resource.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two commands on one handle
     - They take effect in ring order, each in the state left by the one
       before.
   * - RUN, UNLOAD or ABORT while the handle aborts
     - RUN and UNLOAD complete BUSY, ABORT completes OK and the first error
       stays. A RUN taken in the cycles where the drain ends may have its
       BUSY completion written before or after the aborted run's ABORTED
       completion.
   * - ABORT and the end of the run meet
     - Whichever the engine sees first wins. If the run has finished, the
       RUN completes OK and the ABORT completes OK with nothing to do.
       Otherwise the RUN completes ABORTED with HOST_ABORT.
   * - Two errors in one run
     - The first one seen decides ERROR. The order of errors raised in the
       same cycle is free.
   * - An error of run k while run k + 1 of the same handle runs
     - Dropped, and run k + 1 runs on (see Errors and abort).
   * - A command ready to be taken as CONTROL.ENABLE is cleared
     - Whether it is taken before the clear takes effect or held until
       ENABLE is set again is free. It is never dropped.
   * - A completion write response taken in the cycle of a fatal error of
       another cause
     - Dropped like a response taken after the error.
   * - SQ_TAIL written during a fetch
     - The fetch continues up to the new tail. No entry is read twice or
       skipped.
   * - A register written and read in the same cycle
     - The read returns the value before the write.
   * - COUNTER_SELECT written while the counter moves
     - The snapshot includes every event before the cycle of the write.
       Whether it includes events in that cycle is free.
   * - COMM_CMD or RANKMAP_CMD during a load
     - The loader's lookup goes first. A load in progress may see the old or
       the new entry.
   * - CREDIT_LOAD while a work request is outstanding
     - Ignored
   * - Two messages for one slot
     - Each engine handles its incoming messages in arrival order. A
       message for the send side and one for the receive side may be
       handled in either order.
   * - Two receives eligible for one message
     - The one posted first wins. A receive that depends on another through
       the graph is posted after it. The posting order of receives with no
       dependency path between them is free.
   * - Two sends eligible for one RCV_RDY
     - The one posted first wins, with the same posting rule.
   * - The same send announced twice
     - At most one receive is matched. The second SND_RDY or ACK fails the
       conflict check and is dropped.
   * - A FIN or RCV_CANCEL that restarts sends, and a RCV_RDY from another
       peer right behind it
     - The RCV_RDY can take a restarted send. If the rank map sends the rank
       that the RCV_RDY names to another peer than the one it came from,
       whether it sees the restarts is free.
   * - A message after its slot was freed or reused
     - Dropped by the generation check, counter 4 increments.
   * - A data beat or completion after its work request timed out
     - Discarded. The completion frees the tag.
   * - Two operations without a dependency path on the same memory
     - The order is free.
   * - Two runs finishing in the same cycle
     - The order of their completion entries is free.
   * - Operations of several schedules ready in one class
     - They are picked in the order of Dispatch order. The order between
       operations of different classes is free.
