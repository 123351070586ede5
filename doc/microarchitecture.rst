Zander-CI microarchitecture
===========================

Zander-CI is built from eleven kinds of unit, joined in ``zci_top``. Every line
has one home slice, chosen by address bit 6, and each slice has its own
tracker, snoop filter, line buffer and memory interface. The ports, the arbiter,
the snoop engine, response return and the registers are shared by both slices.
All types and widths come from ``zci_pkg``.

.. code-block:: text

   ACE port 0..3  --+                       +-- slice 0: zci_trk, zci_sf, zci_lbuf, zci_mem_if -- memory 0
   ACE-Lite 4..7  --+-- zci_arb (requests,  |
                    |   write data moves) --+-- slice 1: zci_trk, zci_sf, zci_lbuf, zci_mem_if -- memory 1
                    +<-- zci_resp (completions, line buffer beat reads)
   zci_snp: AC/CR/CD of the ACE ports <--> trackers and line buffers of both slices
   zci_regs: APB, timeouts, enables, quota, syndrome log

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Module
     - Instances
     - Job
   * - zci_ace_port
     - 4
     - ACE channel buffers, checker and decode, slot table, write buffer, R and B return in ID order, RACK and WACK, AC/CR/CD
   * - zci_lite_port
     - 4
     - ACE-Lite channel buffers, checker and decode, ID compression, slot table, write buffer, R and B return in ID order
   * - zci_arb
     - 1
     - per-slice arbitration over 16 request sources, tracker classes and quotas, write data moves into the line buffers
   * - zci_trk
     - 2
     - 64 trackers, same-line CAM chain, flows, way locks, filter updates, memory and snoop requests, completions
   * - zci_sf
     - 2
     - 16 way macros and the side array, init engine, lookup pipeline, victim choice, SECDED, update writes
   * - zci_lbuf
     - 2
     - 64 lines of four beats in register-file macros, three write sources and two read sources, beat valid bits
   * - zci_mem_if
     - 2
     - AXI4 master, write staging, R beats into the line buffer
   * - zci_snp
     - 1
     - multicast snoops, one outstanding per ACE port, CR and CD collection, CD into line buffers, snoop timeout
   * - zci_resp
     - 1
     - completion routing to the ports, line buffer beat reads for R
   * - zci_regs
     - 1
     - APB register file, timeouts, enables, quota, syndrome log
   * - zci_ram_1p, zci_ram_1r1w
     - per RAM
     - RAM wrappers with a behavioral model in simulation and the ASAP7 macros in synthesis

Conventions between units
-------------------------

Every transfer between units uses valid and ready unless the text says
*pulse*. A pulse is valid for one cycle and is always taken. Structs are
``zci_pkg`` types. Trackers are named by slice and index (``trk_ref_t``), and a
tracker index is also the memory AXI ID and the line buffer line.

Port to arbiter
~~~~~~~~~~~~~~~

Each port offers one read request (``o_ar_req``) and one write request
(``o_aw_req``), each a registered ``req_t``. The slice is ``addr[6]``. A request
is taken in the cycle ``i_*_req_ready`` is high. A port presents requests of one
channel in the order it accepted them, except that an ACE port may present a
memory-update write (WriteBack, WriteClean, WriteEvict) ahead of its own
earlier writes to other lines. A write request is presented only when its whole
line of W data is in the port write buffer; ``wbuf_line`` names that buffer
line and ``full_line`` is set when all 64 strobes are set.

Arbiter to tracker
~~~~~~~~~~~~~~~~~~

``o_alloc_valid`` with ``o_alloc_req`` allocates a tracker in that cycle. The
tracker returns the chosen index on ``o_alloc_idx`` combinationally in the same
cycle. ``o_can_alloc_normal`` and ``o_can_alloc_mu`` say whether a request of
that class may be presented in the next cycle, already counting an allocation
presented in this cycle. Memory-update writes from ACE ports are of class
*mu* and may use the four trackers reserved for them or any unreserved one.
``o_port_ok[p]`` says the same for the per-port quota (register QUOTA). After a
write is allocated, the arbiter moves its four beats from the port write buffer
into line buffer line ``trk`` and then pulses ``o_wdata_done_valid``; it then
frees the port buffer line with ``i_wbuf_free_valid``.

Port write buffer read
~~~~~~~~~~~~~~~~~~~~~~

``i_wbuf_rd_valid`` with line and beat returns ``o_wbuf_rd_data`` and
``o_wbuf_rd_strb`` in the next cycle. There is no ready: the port serves one
read every cycle.

Tracker to response return to port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tracker sends one ``cpl_t`` per transaction. A read completion is sent once
its first data beat is valid in the line buffer, or at once when it has no data
(``has_data`` clear). A write completion is sent when the B response may be
given. ``resp`` carries RRESP[3:0] for reads (RRESP[3:2] as decided by the
tracker) and BRESP in ``resp[1:0]`` for writes. Response return passes the
completion to the port in the next cycle as a pulse (``i_cpl_valid[slice]``); a
port takes one completion from each slice in a cycle.

The port returns R beats in ID order. For each beat it reads line buffer beat
``{slice, trk, beat}`` through response return (``o_lbr``): a request is
accepted when ``i_lbr_ready`` is high, and the data comes back in the next cycle
on ``i_lbr_data`` with ``i_lbr_data_valid``. Response return grants a beat read
only when that beat is valid in the line buffer, so the port may ask for later
beats before they arrive from memory. Data is returned in request order.

When the last R beat or the B of a transaction has been handshaken, the port
pulses ``o_rdone`` or ``o_bdone`` with the tracker. An ACE port pulses
``o_rack`` or ``o_wack`` with the tracker of the oldest read or write that has
completed its handshake and is waiting for RACK or WACK. Every completion gets
exactly one done pulse. ACE port completions of types that hold their line
(``txn_holds_line``) and of memory-update writes and Evict also get exactly one
RACK or WACK pulse; other ACE port types get a RACK or WACK from the master too,
which the port consumes without a pulse.

Tracker and filter
~~~~~~~~~~~~~~~~~~

A lookup (``sf_lkp_req_t``) names the line and carries the ways of that set
locked by trackers in the cycle it is issued. The filter answers every lookup
exactly three cycles after it was accepted, in order, with ``sf_lkp_rsp_t``:
hit and hit way with the entry, a free way (an invalid entry, not locked), a
victim way with its entry when no free way exists (pseudo-LRU among ways that
are neither locked nor poisoned), ``no_way`` when every way is locked or
poisoned, and ``stale`` when an update to the same set was written after the
lookup read the array. A stale answer must be replayed. An update
(``sf_upd_t``) writes one way and, with ``touch``, marks it most recently used.
Updates take priority over lookups at the macro port. Way locks and the
decision to replay belong to the tracker.

Tracker and snoop engine
~~~~~~~~~~~~~~~~~~~~~~~~

A snoop request names the tracker, the line, the snoop type and the target
ACE ports. The engine sends the AC to each target when that port has no snoop
outstanding, collects one CR from each, writes every CD beat into line buffer
line ``trk`` of the requesting slice, and then pulses one ``snp_rsp_t`` with a
mask per CR bit. The result is sent only after every target has answered and
all CD data announced by DataTransfer is in the line buffer. A target that does
not answer within the snoop timeout is reported in ``timeout`` and counted as
not holding the line.

Tracker and memory interface
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Memory reads and writes are always whole lines of four beats with AXI ID equal
to the tracker index. For a read, each R beat is written into line buffer line
``trk`` and then pulsed to the tracker as ``mem_rbeat_t``. For a write, the
memory interface reads the four beats and their strobes from line buffer line
``trk`` and sends them with those strobes. A B response is pulsed as
``mem_b_t``.

Line buffer
~~~~~~~~~~~

The line buffer holds 64 lines of four 128-bit beats with byte strobes. A
write stores the bytes whose strobe is set, ORs the strobes into the stored
ones and sets the beat's valid bit. Three sources write it (snoop engine, memory
interface, arbiter) and two read it (response return, memory interface), each
with valid and ready. Read data appears in the cycle after the read is accepted.
``o_beat_valid`` gives the valid bit of every beat. ``i_clear_valid`` clears the
valid bits and strobes of one line, and the tracker pulses it when the tracker
retires.

Registers
~~~~~~~~~

The register file drives the port enables, the three timeouts and the quota.
Fault events are pulses of ``flt_t`` from every port, the snoop engine and both
trackers, at most one per source per cycle.

Latency budget
--------------

Cycle 0 is the AR handshake. Each unit must keep to its cycles so that the
miss latency stays under 18 cycles plus L and the dirty hit under 22 cycles
plus d.

===== =========================================================================
Cycle Stage
===== =========================================================================
1     port decode and slot; request register valid, arbiter grant
2     allocation register valid at the tracker; CAM compare, tracker allocated
3     lookup request valid at the filter, macro read
4..6  macro output, per-way compare and ECC, response valid at cycle 6
7     tracker decision; memory AR or snoop request valid at its unit
8     memory AR valid at the memory port; AC valid at the ACE port at cycle 9
8+L   first memory R beat at the memory port
9+L   beat written into the line buffer and pulsed to the tracker
10+L  completion to response return
11+L  completion at the port
12+L  line buffer beat read
13+L  data at the port, R registered
14+L  first R beat valid at the requesting port
===== =========================================================================
