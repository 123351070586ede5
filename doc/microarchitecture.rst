Zander-CI microarchitecture
===========================

Zander-CI is built from eleven kinds of unit, joined in ``zci_top``. Every line has
one home slice, chosen by address bit 6, and each slice has its own tracker,
snoop filter, line buffer and memory interface. The two slices meet only in
the ports, the arbiter, the snoop engine, response return and the registers.
The whole block runs on ``i_clk`` with the synchronous active-low reset
``i_rst_n``. All shared types and widths come from ``zci_pkg``, and the
tracker's internal types from ``zci_trk_pkg``.

.. code-block:: text

   ACE port 0..3  --+                       +-- slice 0: zci_trk, zci_sf, zci_lbuf, zci_mem_if -- memory 0
   ACE-Lite 4..7  --+-- zci_arb (requests,  |
                    |   write data moves) --+-- slice 1: zci_trk, zci_sf, zci_lbuf, zci_mem_if -- memory 1
                    +<-- zci_resp (completions, line buffer beat reads)
   zci_snp: AC/CR/CD of the ACE ports <--> trackers and line buffers of both slices, zci_bar_dvm
   zci_regs: APB, timeouts, enables, quota, syndrome log

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Module
     - Instances
     - Job
   * - zci_ace_port
     - 4
     - ACE channel buffers, checker and decode, slot tables, write buffer, R and
       B return in ID order, RACK and WACK, AC/CR/CD with write-pending marking,
       barrier halves, DVM messages and DVM Complete
   * - zci_lite_port
     - 4
     - ACE-Lite channel buffers, checker and decode, ID compression, slot
       tables, write buffer, R and B return in ID order, barrier halves
   * - zci_arb
     - 1
     - per-slice arbitration over 16 request sources, tracker classes and
       quotas, one write data mover per slice
   * - zci_trk
     - 2
     - 64 trackers, same-line chain, flows of every carried type, way locks,
       victim compare, filter updates, memory and snoop requests, completions,
       read-data notices, exclusive monitors
   * - zci_sf
     - 2
     - 16 way macros and the side array, init engine, lookup pipeline, victim
       choice, SECDED with scrub, update writes, quarantine mask and walker
   * - zci_lbuf
     - 2
     - 64 lines of four beats in two banks, three write sources, response and
       memory reads per bank, byte strobes and error flags, a report of every
       beat written
   * - zci_mem_if
     - 2
     - AXI4 master, two-line write staging, R beats into the line buffer
   * - zci_snp
     - 1
     - multicast snoops, one open per ACE port, CR and CD collection, CD into
       the line buffers, snoop timeout
   * - zci_bar_dvm
     - 1
     - barrier pair answers for every port, DVM messages and Syncs between the
       ACE ports through the snoop engine, DVM Complete timers
   * - zci_resp
     - 1
     - completion routing to the ports, line buffer beat reads for R
   * - zci_regs
     - 1
     - APB register file, timeouts, enables, quota, QoS weights, syndrome log
       and counters, quarantine and release
   * - zci_ram_1p, zci_ram_1r1w
     - per RAM
     - RAM wrappers with a behavioral model in simulation and the ASAP7 macros
       in synthesis

The tracker ``zci_trk`` connects the parts listed below. It keeps the
per-tracker request masks and the tracker-wide assertions itself.

.. list-table:: Tracker parts
   :header-rows: 1

   * - Module
     - Contents
   * - zci_trk_entry
     - the state of one tracker (64 instances), with its request fields, line
       chain, lookup flow and way lock
   * - zci_trk_entry_queue
     - inside each entry, the snoop, memory read, memory write, filter update
       and completion steps, the port handshakes that follow the completion,
       and the write-pending wait
   * - zci_trk_cam
     - the line searches and the registered free-tracker picks
   * - zci_trk_alloc
     - the allocation and eviction enables for each group of eight entries,
       the tracker counts by class, the allocation checks for the arbiter and
       the eviction room
   * - zci_trk_lookup
     - the lookup pick and the lookup's stages along the filter pipeline
   * - zci_trk_decide
     - lookup decisions and the victim compare
   * - zci_trk_fanout
     - the registered lookup decision and the victim and snoop result
       decisions, one copy for each group of eight entries
   * - zci_trk_snoop
     - snoop results and the write-pending bypass
   * - zci_trk_issue
     - request queues towards the other units
   * - zci_trk_mon
     - the slice's exclusive monitors (``zci_excl``) with their set and clear
       registers and the clear pick of bypassing writes
   * - zci_trk_events
     - the tracker of each event from the other units, the write-backs
       released ahead of a snoop, the requesters waiting for snoops, and the
       fault events (``zci_trk_flt``) and read-data notices (``zci_trk_note``)
   * - zci_trk_chain
     - the line chain and way lock assertions, in simulation and the proofs
       only

The snoop engine keeps the request table, the launch pick, the results and the
open DVM snoop in ``zci_snp``. Each ACE port's AC register, CR and CD
collection, CD queue, snoop timeout and fault events, and the CD writes into
the line buffers, are in ``zci_snp_chan``. The register file keeps the syndrome
log with its ranking of simultaneous events in ``zci_regs_log``.

Both port kinds build their read channel, write channel and barrier pairing
from one ``zci_port_core``, which holds ``zci_port_rd``, ``zci_port_wr`` and
``zci_port_bar``. Its ``LITE`` parameter sets the ID width, the slot and write
buffer sizes, the buffer line kept for memory-update writes and the RRESP
width, and on an ACE-Lite port it turns off the RACK and WACK timers. The AR register, the ACE-Lite AW register, the fault queue
and the drained report are in ``zci_ace_port`` and ``zci_lite_port``, and the
ACE port adds its snoop unit ``zci_ace_snoop``.

The read channel of both port kinds is ``zci_port_rd``, which joins
``zci_port_rd_req`` (checker, read split, request presentation and ARREADY),
``zci_port_rd_slots`` (slot table, completions, same-ID order, RACK order and
slot release) and ``zci_port_rd_engine`` (present beats, beat pick, issue and R
queues, R acceptance timeout), and keeps the barrier and DVM logic itself.

Every port takes AR and AW into a ``zci_port_slice`` each, a register of two
entries whose ready is a flop that is high while the second entry is empty. The
read and write channels see only the head entry, so the checker, the read
split, the slot choice, the buffer room and ``o_dvm_cpl`` start from flops and
not from the port inputs, which arrive late in the cycle. The AR register feeds
``zci_port_rd`` through an ordinary valid and ready pair, and the read side's
registered ready looks at the AR at the head. On an ACE port the AW register
sits in ``zci_port_wr_aw`` inside ``zci_port_wr``, which takes the head entry
in the cycle its decision is made (``alloc``), because the raw AW is decoded
there for write-pending snoops. On an ACE-Lite port both registers sit in
``zci_lite_port``, and the AW register feeds ``zci_port_wr`` through a valid
and ready pair, with the write side's registered AWREADY looking at the AW at
the head. A request in either register keeps the port from counting as
drained, so a request taken in quarantine is never carried into the fabric
after a release.

Conventions between units
-------------------------

Every transfer between units uses valid and ready unless the text says
*pulse*. A pulse is valid for one cycle and is always taken. Trackers are named
by slice and index (``trk_ref_t``). A tracker index is also the memory AXI ID
and the line of the line buffer that the tracker owns.

Each unit is placed and routed on its own, so its ports carry the budget of a
path between two units. The net between the two units gets 150 ps of the
2,222 ps period. The driving unit may use 40 percent of the period from its
register to its output port and the receiving unit 60 percent from its input
port to its register, each less half of the net's 150 ps. Every input is driven by
a BUFx2 cell and every output carries a 9 fF load. A path from an input
straight to an output of one unit belongs to a chain of three or more units,
and the ports on such a chain get the budgets that ``make budgets`` writes,
which take 150 ps for each net of the chain and split the rest of the period
over its units in proportion to each unit's own delay. For hold, an output must not change
earlier than 2 percent of the period after the clock edge, and an input relies
on no more. Both budgets are counted from the clock at one register of the
unit, because the chip's clock tree reaches the registers of every unit at
about the same time.

Port to arbiter
~~~~~~~~~~~~~~~

Each port offers one read request (``o_ar_req``) and one write request
(``o_aw_req``), each a registered ``req_t``. The slice is ``addr[6]``. A request
is taken in the cycle ``i_*_req_ready`` is high. A port presents the requests of
one channel in the order it accepted them, with one exception. An ACE port may
present a memory-update write (WriteBack, WriteClean, WriteEvict) ahead of its
own earlier writes to other lines, so that the trackers reserved for such writes
can always be reached. A write request is presented only when its whole line of
W data is in the port write buffer. ``wbuf_line`` names that buffer line and
``full_line`` is set when all 64 strobes are set.

An ACE port holds a line-holding request (``txn_holds_line``) while an earlier
request with the same ID on the same channel is open in the other slice. This
keeps two ports with crossed same-ID pairs from deadlocking across the slices.

Arbiter to tracker
~~~~~~~~~~~~~~~~~~

``o_alloc_valid`` with ``o_alloc_req`` allocates a tracker in that cycle. The
tracker returns the chosen index on ``o_alloc_idx`` combinationally in the same
cycle. ``o_can_alloc_normal`` and ``o_can_alloc_mu`` say whether a request of
that class may be presented in the next cycle, already counting an eviction
that may be taken. Each has one bit for every kind of allocation that can be
in flight in the cycle (none, normal or memory-update, indexed by
``ALLOC_NONE``, ``ALLOC_NORMAL`` and ``ALLOC_MU``). Memory-update writes from
ACE ports are of class *mu* and may use the four trackers reserved for them or
any unreserved one. ``o_port_ok[p]`` does the same for the per-port quota
(register QUOTA) when port ``p`` has no normal allocation in flight, and
``o_port_next_ok[p]`` when it has one. The quota counts normal trackers only,
and the arbiter lets memory-update writes past a full quota.

The tracker computes these checks one cycle early, from its counts after that
cycle's allocation and victim, and holds them in flops for every case of the
next cycle. The outputs select among the flops only with the registered victim
flag, so they never depend on the allocation inputs. The arbiter keeps its own
flops of the kind and port of the allocation it has in flight (``alloc_mu_r``
and ``alloc_normal_r``, apart from the request register with its large load)
and selects the checks with them. The path from the allocation register into
the pick and back to the ports therefore stays inside the arbiter. The checks
see a retirement one cycle after the counters do, which can only hold a
request back. The tracker registers QUOTA (``quota_r``) and computes the
checks from the registered value, so no path runs from the register file
through the tracker to the arbiter. A new QUOTA value therefore takes effect in
the tracker one cycle after the register file shows it, and the checks made
against the old value are still in the flops in the cycle after that. The
tracker holds ``o_port_ok`` and ``o_port_next_ok`` low for every port in that
cycle, with a flag registered when the new value arrives (``quota_changed_r``),
because a lowered quota would otherwise let one more request through. No cycle
is added to the request path.

The arbiter grants one source per slice per cycle among the sources that are
eligible by slice, class, quota and mover room, by the rules of the interface
specification, section "Arbitration and QoS". Each request has a wait counter,
and its aged flag is compared with QOS_AGE and registered a cycle ahead. The
credits of the weighted round robin are kept per slice and source. Every
source falls into one of nine levels (the aged level, and per class the sources
with and without credit). The eight class levels are round robin and share one
pointer, which moves just past every grant.

The tracker's checks (``o_can_alloc_normal``, ``o_can_alloc_mu``,
``o_port_ok`` and ``o_port_next_ok``) arrive late in the cycle, so the pick
orders the sources without them. From the registered state and the request
fields, row i of a 16 by 16 matrix marks the sources that go ahead of source
i: every source of a higher level, in the aged level every older request, and
in a class level the first at or above the pointer, else the first at all.
The rows are masked with the sources that are present and have mover room.
A source is granted when it passes the checks and no source in its row
passes them, so the checks enter only a 16-bit AND-OR per source. The
assertion ``a_grant_by_level`` compares every grant with a pick made level by
level.

The aged level picks the oldest request from an arrival order matrix
(``older_r``), in which row i marks the sources whose requests arrived before
that of source i. A granted or idle source is moved behind every other source
when the matrix is written, so the pick itself is a 16-bit AND-OR per source,
which is no deeper than a round-robin pick. A pointer would not do for this
level, because a request that competes only at quota or tracker openings can
meet the pointer in the same place at every opening and lose each time.
``zci_arb_qos`` holds the pick of one slice. The assertion
``a_aged_wait_bound`` counts, for every source, the cycles in which its request
is aged, competes and is not granted, and checks that there are never more than
15.

A write is granted in cycle N and allocated in N+1. Its mover reads the port
write buffer from N+2, writes the four beats into line buffer line ``trk`` in
N+4 to N+7, pulses ``o_wdata_done_valid`` in N+8 and frees the port buffer line
with ``i_wbuf_free_valid`` in N+9.

Port write buffer read
~~~~~~~~~~~~~~~~~~~~~~

``i_wbuf_rd_valid`` with line and beat returns ``o_wbuf_rd_data`` and
``o_wbuf_rd_strb`` in the next cycle. There is no ready, because the port serves
one read every cycle. The data comes straight from the write buffer's
register-file macro, about 220 ps after the clock edge, and crosses the
mover's eight-way port select into its beat queue register in the same cycle.

Tracker to response return to port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tracker sends one ``cpl_t`` per transaction. A read completion is sent once
its first data beat is in the line buffer, or at once when it has no data
(``has_data`` clear). When CD beats that the tracker did not use already sit in
its line, the completion waits for the last memory beat instead. This is needed
because the port has already been told of those beats by their notices, and
would otherwise send them. A write completion is sent when the B
response may be given, which is after the memory B for every type that writes
memory. ``resp`` carries RRESP[3:0] for reads (RRESP[3:2] as decided by the
tracker) and BRESP in ``resp[1:0]`` for writes. Response return passes the
completion to the port in the next cycle as a pulse (``i_cpl_valid[slice]``),
and a port takes one completion from each slice in a cycle.

Each accepted read takes a slot, and the slot records the slot of the previous
read with the same ID. A slot may send R beats once it has completed and its
predecessor's last beat has been picked, so the beats of one ID leave in
request order with no gap between bursts. Data can therefore wait in the line
buffer, and the memory R channel is never held for ordering.

The R engine of a port is not tied to one transaction. In every cycle it picks,
round robin, one started slot whose next beat is in the line buffer of its
slice, and pushes that beat into a two-entry issue queue. A slot that completes
in the current cycle can be picked at once. The port learns which beats are
written from the read-data notices described below and keeps a registered
four-bit present mask per slot. Beats of different IDs interleave beat by
beat unless ``i_rd_interleave_off`` is set, in which case a started burst, all
its pieces included, keeps the R channel until its last beat. A split burst
whose last piece has not yet been accepted by the arbiter starts only when no
other fabric read of the port still has beats to pick, because its later pieces
can need trackers or quota that those reads hold.

The head of the issue queue is the port's registered beat read ``o_lbr``
(``{slice, trk, beat}``), held until ``i_lbr_ready``. The data and the beat's
error flag come back in the next cycle on ``i_lbr_data`` and ``i_lbr_err`` and
enter a four-entry R queue. A beat is picked only when the issue queue, the read
in flight and the R queue leave room for it, so a stream runs at one beat per
cycle. A beat whose error flag is set is returned with RRESP[1:0] = SLVERR, even
after earlier beats of the burst went out OKAY. The first R beat is valid at the
port three cycles after the completion pulse when that beat is already in the
line buffer. A beat that lands later, such as the addressed beat of a WRAP read
that memory returns third, waits one more cycle for the registered mask.

A ReadNoSnoop whose burst touches more than one line (``o_pieces`` of the
checker above 1) is split in the port into line pieces, in the burst's address
order. The AR takes the slot of the first piece and closes AR, and each later
piece takes one more slot per cycle. A WRAP burst that starts inside a line
gives that line two pieces, the first and the last. Every piece is a fabric
request of its own to its home slice, and because the pieces share the ID, the
slot chain returns their beats in address order across both slices. Only the
last beat of the last piece carries RLAST, and only the last piece waits for
RACK. The slot of an earlier piece is freed once its last beat has been taken
on R, not when it is picked, because its tracker may send notices until then.
The checker gives a barrier half or a DVM request one piece whatever its burst
fields, because the port ignores them, so neither is ever split.

When the last R beat or the B of a transaction has been handshaken, the port
pulses ``o_rdone`` or ``o_bdone`` with the tracker. An ACE port pulses
``o_rack`` or ``o_wack`` with the tracker of the oldest read or write that has
completed its handshake and waits for RACK or WACK. Every completion gets one
done pulse, except that of a WriteBack, WriteClean, WriteEvict or Evict from an
ACE port. That tracker has already retired when its completion is sent, and its
index may be in use again, so the port pulses neither ``o_bdone`` nor
``o_wack`` for it and keeps its B order and WACK order in its own slot. ACE
port completions of line-holding types also get one RACK or WACK pulse. Other
ACE port types get a RACK or WACK from the master too, which the port consumes
without a pulse.

A read that fails a check holds no line in the fabric, so the ACE port holds
snoops of its line itself. Its slot is marked when the AR is taken, and the
hold starts when its last beat enters the R queue, because from then on only
RREADY decides when that beat is taken. The hold ends when the read leaves the
RACK queue (at its RACK, at its RACK timeout or at a flush), or ACK_TIMEOUT
cycles after the last beat handshake, whichever comes first. Each held slot
keeps its own deadline, because a read behind another in the RACK queue has
its RACK timer started late. ``zci_port_rd`` compares the line of the snoop
offered by the fabric with every slot and registers the result, and
``zci_ace_port`` holds the snoop unit's ``i_snp_valid`` and its own
``o_snp_ready`` low while a held slot matches. No path runs from the snoop
inputs to ``o_snp_ready``, so while any hold is active a newly offered snoop
waits one cycle for its compare. Without a local answer the snoop latency does
not change.
A local answer keeps its slot until its RACK, so the held lines never outnumber
the read slots and no hold is dropped for room. Barriers, DVM messages and DVM
Complete that the port answers by design, and reads answered in quarantine,
are not held, and a quarantine or an R acceptance timeout clears every hold.
The RACK never waits for a snoop, so the hold cannot deadlock the snoop unit.

The write side of a port is ``zci_port_wr``, which joins ``zci_port_wr_aw``
(AW acceptance and the ACE AW register), ``zci_port_wr_class`` (the checker and
what the channel does with the AW at the head), ``zci_port_wr_slots`` (the slot
table, the fields and state of every slot, completion counting and the barrier
AW half in ``zci_port_wr_bar``), ``zci_port_wdata`` (W data and buffer
accounting), ``zci_port_wr_req`` (the normal and memory-update queues and the
offer register towards the arbiter) and ``zci_port_wr_resp`` (the B queue,
tracker done pulses, WACK order, the B acceptance timeout, their fault events
and the notices of pending, cancelled and finished memory-update writes). The
pieces of a split write are retired from a pending vector of 128 trackers, and
the lowest pending tracker is picked into a register one cycle ahead, so the
priority search does not lie on the path to ``o_bdone``.

``zci_port_wdata`` counts the buffer lines in use or promised to taken AWs, once
for all writes and once for normal writes. An ACE port takes the AW at the head
of its AW register when a registered gate (slot free, checker event room,
barrier queue room) is set, no barrier is pending if the AW is one, and the
buffer has room for the AW's own lines. For the room, the counts of each cycle
are compared with every line count an AW can add, and the results are shifted
by the lines of that cycle's AW and registered. The next AW's line count from
the checker then only selects one registered bit. Normal writes may fill 15
lines and memory-update writes all 16. Every line that an ACE write touches is
promised when its AW is taken, so an ACE W beat never waits for a line. The
ACE-Lite write side keeps its registered ready, which needs room for its largest
AW in the cycle after it has taken one.

The W data timeout counts the cycles with WREADY high for the write at the
head of the steering queue, and the counter clears when the head leaves. The
present cycle counts when WREADY is high in it, so the counter is compared with
the limit and with the limit less one, both registered, and the registered
WREADY picks the result. WVALID then enters the timeout only at its last gate.

An AW counts as write-pending for snoops while it is offered on the inputs,
while it waits in either entry of the AW register, and while its slot is open.
For the inputs, a second checker decodes the raw AW, and its answer is kept
with the entry in the register.

A barrier AW half takes a write slot in its same-ID chain and no buffer line,
and it never enters the fabric. The port keeps at most one pending. On both port
kinds the next barrier AW waits at the head of the AW register until the pending
one completes, on an ACE-Lite port because its write side holds its ready low
for it. A normal write taken after it waits at the head of the normal write
queue, except an Evict, while WriteBack, WriteClean and WriteEvict go on through
their own queue. When the half is taken, ``zci_port_wr_bar`` notes every slot
open at that moment and forgets each one as it frees. Its ready is registered
and rises once every noted slot has all its completions, was answered by the
port, or was cancelled. A slot still collecting W data, or with line pieces not
yet sent, is not complete, so a barrier never passes a write that has not
entered the fabric. On the done pulse the barrier slot completes and its B goes
out in same-ID order, with the response the pairing gives (OKAY, or DECERR for a
failed pair). A quarantine completes the pending half at once.

A barrier AR half takes a normal read slot in its same-ID chain and a place in
the presentation order, but it never reaches the output register. Barrier
halves on AR queue in order. At the head of the order the half holds every
later read, and the read side's ready rises once every fabric read taken
before it has had its last beat taken on R and the output register is empty.
A completion alone does not count, because a read can complete before its
data has arrived or while the master holds RREADY low. On the done
pulse the half leaves the order, its slot completes with one R beat (OKAY, or
DECERR for a failed pair) in same-ID order, and the reads behind it go on.
Both readies are registered and fall in the cycle after the pulse. The ACE-Lite
read side has the same barrier logic, built without the DVM queue.

``zci_port_bar`` pairs the halves of a port. It keeps a queue of up to four
halves per channel in the order they were taken, each with its ID, AxBAR[1]
and whether it failed a check, and a pointer to the oldest half not yet judged
on each channel. In every cycle it judges at most one pair: two matching
oldest halves, two differing ones (both faulted), or one oldest half that has
waited ``ACK_TIMEOUT`` cycles while the other channel has none. The wait counter
holds in cycles in which the other channel's valid is high at the pins or its
input register has a request, and a half expires only on the registered count,
so the pins reach only the counter's enable. A fault waits
until the port's event queue for that channel has room. Judged halves leave
the queue in order: a failed half at once (the checker already answered it),
a good half of a failed or faulted pair when its own side is ready, with a
DECERR done pulse to that side, and a good pair when the barrier and DVM unit
pulses ``i_bar_done``. ``o_bar_ready`` to that unit is high while both heads
are a good pair and both sides are ready. The queues also set AR and AW
readiness, through the checker event room inputs of the two sides, so that no
fifth half is taken on a channel. A quarantine empties both queues.

DVM messages also take normal read slots, but they wait in a queue of their own
beside the presentation order, so no read waits behind them. Each message
counts the barrier AR halves still pending ahead of it, and it leaves the queue
once that count is zero. A message with ARADDR[0] set waits for the next
DVM message, its second part, which follows it at once even when a barrier was
taken between the two. A barrier taken there may wait on reads that return only
after the message. Both parts go out as one ``dvm_req_t`` on ``o_dvm_valid``.
The port keeps one request open until ``i_dvm_done``, which completes the slot
of each part with one R beat (OKAY).

A DVM Complete is answered by the port like a local answer without a syndrome,
and ``o_dvm_cpl`` pulses, from a flop, in the cycle after the read side takes
its AR from the AR register, so two cycles after the AR handshake on an idle
port. ``o_ar_wait`` is a flop that is high in the cycle after one in which an
AR waited at the head of the AR register, not taken by the read side. The
port's DVM Complete may be behind that AR or on the AR wires, so ``zci_top``
connects the flags of the four ACE ports to ``i_ar_wait`` of the barrier and
DVM unit, which holds the port's DVM Complete timers with it. The ACE read slot
table has ``ACE_RD_SLOTS + DVM_CPL_SLOTS`` slots. A normal AR, or the next
piece of a read split, takes a slot only while fewer than ``ACE_RD_SLOTS``
normal slots are open. A DVM Complete may take any free slot,
even while a split of another ID is running, in which case the split waits for
one cycle. The read side's ready is registered and looks at the AR at the head
of the AR register, so in the cycle after it takes an AR it admits only a normal
AR. From the cycle ``i_quar`` is high, the pending barrier half and every DVM
message of the port complete at once, ``o_dvm_valid`` and ``o_bar_ready`` fall
in the next cycle, and the responses are dropped with the other open responses.
Both are flops or come from flops only, so no path runs from ``i_quar`` to an
output of the port, and a done pulse that answers a ready seen in the first
quarantine cycle is ignored.

From the cycle ``i_quar`` is high, the read side of a port answers every new AR
with SLVERR and its beat count and logs no event. Beats of reads accepted before
are dropped at the R queue instead of being presented, while the port still
pulses ``o_rdone`` for every tracker and takes every delivered read as
acknowledged, so the trackers retire. An R beat that waits ``RESP_TIMEOUT``
cycles logs R_ACCEPT_TIMEOUT, and from then on every R beat is dropped the same
way until the port is released.

A beat that the port is already offering when its drop starts is never
withdrawn. It moves from the head of the R queue into a hold register, which
drives R with the same payload until the handshake, and it leaves the queue as a
dropped beat in the same cycle. Its slot, its tracker and the beats queued
behind it therefore drain at once, and the port can count as drained while the
beat is still held. The queue is not presented while the hold register is full,
so none of the dropped beats follows the held one, and the local answers given
during the quarantine and the reads taken after the release follow only its
handshake. The acceptance timer skips a held beat while responses are dropped.
After the release it times the held beat only while another beat waits behind
it, so a master that never takes it is caught by a second R_ACCEPT_TIMEOUT
instead of stalling the port's new reads, and an idle master that keeps RREADY
low after its reset is left alone.

A held last beat that the master takes after the release belongs to a read that
retired without its RACK. Because the master acknowledges every last beat it
takes, ``zci_port_ack`` counts one owed RACK for it, and the RACK is absorbed
with a LATE_ACK event. A held beat taken while the drop lasts owes nothing,
because every RACK is ignored then. The write side holds a B in the same way,
with its own hold register, acceptance timer and owed WACK.

A missing RACK logs RACK_TIMEOUT, and in the same cycle the port retires the
read with its RACK pulse to the tracker. ``zci_port_ack`` then counts one owed
RACK, and the next RACK from the master takes one off that count instead of
freeing the oldest delivered slot. The write side does the same with WACK. A
quarantine or dropped responses clear both counts.

With a small ACK_TIMEOUT the timeouts of a row of delivered slots fire every
other cycle, faster than a fault source is served when others compete. A
timeout event names its slot, so it cannot be counted. ``zci_port_ack``
therefore holds an expired slot until a registered copy of its source's room is
set, and fires then. An acknowledge that arrives while the slot is held is
taken for it, and a late one leaves the slot held.

A master can send every owed acknowledge in consecutive cycles, and RACK and
WACK have no ready, so their LATE_ACK events cannot hold the master off.
``zci_port_ack`` therefore moves each late acknowledge from the owed count into
a count of unlogged events, and offers one event per cycle on a fault source of
its own while that source has room. The events carry no ID or address, so the
count holds them exactly. The owed and unlogged counts together hold at 63, so
every acknowledge that the port takes as late reaches the log. A flush clears
the owed count but keeps the unlogged events. The read
side counts as drained when no slot is open, no split is running and no done or
RACK pulse is pending.

Line buffer to port notices
~~~~~~~~~~~~~~~~~~~~~~~~~~~

No port sees the line buffers' valid bits. Instead, every beat written into a
line buffer is reported by ``zci_lbuf`` on ``o_wr_valid`` and ``o_wr`` (one per
bank, ``{trk, beat}``) in the cycle of the write, whichever of the three sources
wrote it. The slice's ``zci_trk_note`` looks up the tracker that owns the line
and, when that tracker serves a read that returns data (ReadNoSnoop, ReadOnce,
ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique), registers a notice for
the requester's port and slot. The notices of both slices, two lanes per
slice, reach every port in the next cycle as ``i_note_valid`` and ``i_note``,
so a port sees at most four notices a cycle, two from each slice.

.. list-table:: Notice (``rd_note_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``port``
     - 3
     - requester port of the tracker
   * - ``slot``
     - 5
     - read slot of that port
   * - ``beat``
     - 2
     - beat of the line that was written; its bank is ``beat[0]``

A port registers the notices addressed to it and sets the named beat in the
slot's present mask in the next cycle, so that the notice inputs, which arrive
late in the cycle, do not run through the beat pick. The mask is cleared when
the slot is allocated and collects notices from then on, so a notice may come
before or after the slot's completion, and CD beats written ahead of the
completion of a dirty hit are not lost. A notice that arrives in the allocation
cycle of its slot belongs to the slot's previous read and is dropped at the
register. The beat's error flag is not in the notice. It is read from the line
buffer with the data. The completion cycle and every later pick check the
registered notices as well as the mask. The notice of a miss's first beat
reaches the port one cycle before its completion, so the beat is picked in the
completion cycle and the miss latency is unchanged.

A tracker can write beats that its read does not return, such as the other
beats of a partial read, and memory may still write them after the slot's last
beat has gone out. So that such a notice never reaches a slot that holds a new
read, a tracker stops sending notices in the cycle the port's ``o_rdone`` for
it arrives, and the port frees a slot no earlier than the cycle of that pulse.
Every slot of a split burst, earlier pieces included, is freed after its last
beat is taken for this reason. Notices that name a slot not open or already
delivered are caught by an assertion in ``zci_port_rd``.

Tracker and filter
~~~~~~~~~~~~~~~~~~

A lookup (``sf_lkp_req_t``) names the line and carries the ways of its set that
are locked by trackers in the cycle it is issued. The filter accepts a lookup
only in a cycle with no array write, so updates and repairs take priority at the
macro port. It answers every lookup three cycles after accepting it, in order,
with ``sf_lkp_rsp_t``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``hit``, ``hit_way``, ``hit_entry``
     - a valid entry with the tag of the line and no uncorrectable error
   * - ``free_valid``, ``free_way``
     - the lowest way that is invalid or uncorrectable, not locked and whose
       poison copy is clear
   * - ``victim_valid``, ``victim_way``, ``victim_entry``
     - only when no free way exists, the pseudo-LRU way among valid ways that
       are neither locked nor poisoned (entry bit or poison copy)
   * - ``no_way``
     - neither a free way nor a victim exists
   * - ``stale``
     - an update to the set was accepted in the cycle the lookup was accepted
       or in the two cycles after, or a correctable error was found
   * - ``degraded``, ``ecc_corrected``, ``ecc_uncorrectable``
     - the set is degraded or has an uncorrectable word, and the error flags
       of this read
   * - ``lost_poison``
     - the poison copy of a way with an uncorrectable word is set, so a line
       rebuilt in this set must be poisoned

A stale answer must be replayed. An update (``sf_upd_t``) writes one way and,
with ``touch``, marks it most recently used. It also writes the way's poison
copy in the side array through the bit mask. A correctable error is scrubbed by
a repair write of the lowest corrected way, which is dropped if an update to the
set was accepted in the cycle of the lookup or the next, or if any other write
reached the set after the read, because that write may have scrubbed the same
word. The degraded flag that a lookup acts on is the one its set holds after
every flag write that follows the read, the one the walker has planned for the
next cycle included. An uncorrectable word
is never a hit, and the degraded flag of its set is written once. Way locks and
the decision to replay belong to the tracker.

The filter takes the quarantined ACE ports on ``i_quar``. The hit, free and
victim choice of a lookup answered in cycle N+1 or later sees every entry
through the mask of cycle N. The mask clears the presence bit of each
quarantined port, and poisons and clears owner-unique an entry that names such a
port owner-unique. An entry left with no presence bit, no poison and no
owner-unique bit is invalid.
Every update and repair write passes through the same mask, and so does the
poison copy written with it. The filter pulses ``o_flt_valid`` with the
uncorrectable event of a lookup in the cycle of its answer, and with that of a
walker step in the cycle after its write. Corrected words are counted as their
repair or walker write lands and leave as ECC_CORRECTED events, one in each
cycle without an uncorrectable event.

Filter walker
~~~~~~~~~~~~~

The walker (``zci_sf_walk``) makes the mask permanent in the array. A port that
becomes quarantined starts a walk of all 2,048 sets at once, also while another
walk runs, and ``i_degraded_clear`` starts a clear walk. One read pointer serves
every walk, and each walk ends when the pointer has passed every set since it
started, so a walk that joins late wraps around. ``o_walk_busy`` is high from
the cycle after the walk starts until its last write.

Each step reads one set of all 16 ways in a macro cycle that no write and no
lookup wants. When the walker has waited 15 cycles it takes the next cycle that
no repair holds, ahead of lookups and updates. The read is planned from
registered state, and a lookup offered in the same cycle cancels a planned read
that is not forced. The lookup valid arrives late in the cycle, so the RAM
enables do not wait for it and the lookup set is the last choice of the macro
address. The decoder checks the words in
the next cycle, and the walker writes the corrected and masked entries of every
way that changes two cycles after the read, together with their poison copies.
That write goes ahead of repairs and updates, which wait in their registers. A
way written by an update or repair in the cycle between read and write is left
alone, because it already holds the newer entry. An uncorrectable word is never
rewritten. The walker reads the side array with the ways. A step that finds an
uncorrectable word in a set that is not degraded sets its flag and raises
ECC_UNCORRECTABLE, and a step counts each corrected word it writes back. A
degraded flag that a held repair sets for the same set is left to that repair.
A step of a clear walk also writes the degraded flag, set when the set holds an
uncorrectable word. A lookup that finds an uncorrectable word notes its set,
and the next clear walk to read that set keeps its flag set, because the broken
way may have been written again in between. The walker holds three notes: two
for sets ahead of the running clear walk, and one for a set found behind it or
while no clear walk runs, which becomes a note of the next clear walk when
``i_degraded_clear`` starts it. A set that finds no free note spoils the walk
it belongs to, after which that walk writes no zero flag. When
``i_degraded_clear`` starts a walk, the sets still held for the running walk,
the set held for the next walk and a set found in that cycle are merged into
the two notes of the new walk in that order, and a third distinct set spoils
the new walk from its start. A spoiled walk that starts again stays spoiled,
because a set that it could not note may lie anywhere. ``o_degraded`` is set by every degraded
flag written and cleared at the end of a clear walk that wrote none and was not
spoiled.

Under a lookup every cycle a step takes at most 19 cycles, which bounds a walk
to 38,915 cycles. The walk takes at most one macro cycle in 16 for its reads,
plus a write cycle for each set that changes.

Tracker and snoop engine
~~~~~~~~~~~~~~~~~~~~~~~~

A snoop request names the tracker, the line, the snoop type and the target ACE
ports. The engine holds eight requests per slice. Each idle ACE port gets the
oldest request not yet sent to it, and a port has one snoop open at a time. The
engine collects one CR from each target, writes every CD beat into line buffer
line ``trk`` of the requesting slice, and then pulses one ``snp_rsp_t`` with a
mask per CR bit and a mask of write-pending answers. The result is sent only
after every target has answered and all CD data announced by DataTransfer is in
the line buffer. A target that does not answer within the snoop timeout is
reported in ``timeout`` and counted as not holding the line. CD beats are
written with ``fill`` set, so they land only in bytes that the line does not
hold yet, and W data moved in first survives. Every CD beat of every target is
still written, and nothing else in the engine relies on CD overwriting.

Only the port sees the master's handshakes, so the engine times a snoop from
the port's reports. ``zci_ace_snoop`` pulses ``o_ac_taken`` one cycle after
the AC handshake and ``o_line_taken`` one cycle after the fourth CD beat of the
snoop's own line, the same delay as its CR. The engine's count starts when it
hands the snoop to the port, which catches an AC that the master never takes,
and starts again at ``o_ac_taken``. The deadline is judged one cycle after the
last cycle in time, with the CR and line reports of that cycle counted, so the
boundary at the master is exact. Beats that wait in the port's queue for the
engine's FIFO or the line buffer therefore count as arrived. A snoop that
missed its deadline stays late in ``late_r`` while its beats drain from the
engine's FIFO, and an answer that arrives meanwhile does not save it. An answer
in time clears the count, so CD is taken again.

A port is out of snoops from its snoop timeout, or from the cycle its bit of
``i_quar`` rises, until the falling edge of that bit or reset. While it is out,
it is offered no AC, its CR is ignored, its CD is taken and dropped, and every
request reports it as timed out at once, in both ``timeout`` and ``gone``. The engine removes such ports from
every target mask, the broadcast snoops of degraded sets included, and leaving
out the requester is the tracker's job. An AC that waits for the port when
``i_quar`` rises is withdrawn in that cycle, so the port must not expect an
offered snoop to stay. The port's own ACVALID towards the master is not
withdrawn: ``zci_ace_snoop`` holds an AC it offers until the handshake, takes
and drops the answer, and stays busy, so not drained, until the handshake. A snoop open at the port ends as timed out, without a
fault event. The engine tells the port of each snoop timeout on
``o_timed_out``, a register set in the cycle after the timeout, when the port
is already out. Its queued CD beats are discarded, except a beat that the line
buffer has been offered, which must be written. The result waits for that
write, so no CD write reaches a line after its result. The line buffer write
pick sees a quarantine one cycle late, through ``dead_r``, so that ``i_quar``
does not run through the write, the line buffer's grant and back into the
result in one cycle. A beat that the pick offers in the first quarantine cycle
is therefore written like one offered before, and at most one beat of the open
snoop is written after the quarantine starts. A release must come
after the open snoop has ended, which the quarantine walk ensures.

The port's ``o_cd_valid`` comes from registers only. A beat that it offers in the
first quarantine cycle therefore stays valid for that cycle, and the engine,
which sees the same ``i_quar``, holds CD ready and drops the beat without
writing it. From the next cycle the port offers no CD until the release.

``zci_ace_snoop`` ends its open snoop in the first cycle of a quarantine and
in the cycle that ``i_timed_out`` is high, whatever POLICY holds. Such a snoop
still has an answer coming, because the master sends a CR for every AC it has
taken and a CD line for every CR with DataTransfer, unless it is reset first.
``zci_ace_snoop`` counts these answers in two registers. The CR count rises
when a snoop ends before its CR has arrived, and when the master takes an AC
during a quarantine or after the timeout of its snoop, which ``orphan_r``
marks while the AC is offered. The CD count is kept in beats. It rises by four
at a late CR with DataTransfer, less any beats taken ahead of it, and by the
beats still missing when a snoop ends after its CR. The master answers in AC order, so every CR is late while the CR count is
not zero, and every CD beat is late while the CD count is not zero. A late
answer is taken and dropped and never reaches the engine, and the next snoop
waits for an answer of its own.

The engine sees a CR one cycle after its handshake and times the snoop out
without it, so a CR that the port takes in the timeout cycle or in the cycle
that ``i_timed_out`` is high is late for the engine. The port logs such a CR
as late on channel CR at once, owes the rest of its line without a mark, and
does not pass it on. A CR taken a cycle earlier has reached the engine, whose
timeout then names channel CD, and the port cuts the line as above. A beat of
that line taken in either of the two cycles is its first late beat, so the port
logs it on channel CD at once and owes the rest of the line without a mark. Beats
still queued for an ended snoop are dropped, and ``o_cd_valid`` falls in the
next cycle.

The master of a quarantined port is reset before the release, and after its
reset it sends nothing for an AC taken before it. ``quiet_r`` counts the cycles
since the port's last AC, CR or CD handshake and holds at its maximum, and
``silent_r`` is set while that count has reached SNOOP_TIMEOUT. The first cycle
of a quarantine restarts the count as a handshake does, so that answers owed
since an earlier timeout get SNOOP_TIMEOUT cycles in the quarantine. In a quarantined
cycle with ``silent_r`` set and no handshake, every owed answer is taken as
lost, and the counts, ``ahead_r`` and the mark are cleared. An owed answer that
arrives exactly SNOOP_TIMEOUT cycles after the last handshake is still
absorbed. One cycle later it is taken and dropped like any answer in a
quarantine, without LATE_SNOOP. With SNOOP_TIMEOUT at 0 nothing lapses, so the
release waits until every owed answer has arrived.

``o_idle`` is low while an answer is owed, so the port does not report itself
drained and the release waits until the owed answers have arrived or lapsed.
A master that takes the offered AC after its reset therefore has its answer
absorbed, even when RELEASE is written before that answer arrives. The counts are zero when ``i_quar`` falls,
which an assertion checks, and the release does not clear them itself. After
a timeout that only logs, nothing lapses, so the counts hold until the late
answer arrives, a quarantine lets it lapse, or the fabric is reset.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Meaning
   * - ``owed_cr_r``
     - CR handshakes owed, 1 bit
   * - ``owed_cd_r``
     - CD beats owed by known lines, 3 bits, at most one line
   * - ``ahead_r``
     - beats taken ahead of an owed CR, up to one line
   * - ``mark_r``
     - one late line whose CR came in time
   * - ``orphan_r``
     - an offered AC whose snoop has ended, which owes its whole answer

A CD beat that arrives while a CR but no CD beat is owed belongs to the owed CR
if that CR has DataTransfer, and otherwise to a later snoop. The port takes such
a beat only while no snoop of its own is open, and it counts up to one line of
them in ``ahead_r`` against the next late CR with DataTransfer. CDREADY stays
low for a snoop of the port's own while a CR is owed, but no such snoop is
open then, because a port that owes answers is out of snoops.

While no answer is owed, no AC is offered or open and no CR is awaited,
CDREADY is high and a beat is taken and dropped, because the master sends CD
only after the AC handshake of its snoop. A line sent under a CR without
DataTransfer is therefore dropped as long as the master sends it before the
port offers its next AC. Beats that the master still offers then wait for that
AC handshake and are taken as that snoop's data, because nothing tells them
apart. The decision uses registers and the snoop handshake only, so no path
runs from CRVALID or CDVALID into it.

Only the one snoop open or offered when the port leaves snoops owes an answer,
because the engine sends it no further snoop until a release, and the release
waits for the counts. The CR count is therefore one bit and the CD count is
sized for one line, and assertions check both bounds. Each late CR raises LATE_SNOOP on
channel CR. A late line whose CR came in time raises LATE_SNOOP on channel CD at
its first beat. That line is cut when its snoop ends, when nothing is owed
yet, so no owed beat comes ahead of it and the mark needs no position. The
two events go to ``zci_port_flt`` on two sources of their own. Each is held in a
register until its source has room, and an assertion checks that no second
event of the same kind arrives while one is held. One ended snoop raises at
most one of each, and the next can end only after a release, which follows a
filter walk.

Barrier and DVM unit
~~~~~~~~~~~~~~~~~~~~

``zci_bar_dvm`` answers the barrier pairs of every port and carries DVM
messages between the ACE ports through the snoop engine.

Each port, ACE and ACE-Lite, holds ``o_bar_ready`` high while its oldest
barrier pair may complete. The unit pulses ``o_bar_done`` of the port in the
cycle after it sees the level high, and the port answers both halves. The port
drops its level in the cycle after the pulse, and the unit does not pulse it
again until it has seen the level low.

A port offers one DVM request at a time (``dvm_req_t``, both parts of a
two-part message), and the unit keeps one DVM snoop open at the engine. It
takes the requesting ports in turn, except that a DVM Complete owed to an
originator goes first. The targets are the other ACE ports that are not
quarantined when the request is taken. ``o_dvm_done`` is pulsed to the
originator in the cycle after the engine's ``o_dvm_done``, unless the
originator was quarantined meanwhile, because a quarantined port completes its
own request.

A Sync is taken from a port only while that port has no Sync open. When the
engine takes the Sync snoop, every target is entered as owing a DVM Complete
for it, so you can send a DVM Complete even before the other targets have
answered. The entries of a target are ordered by the Syncs they belong to, and
``i_dvm_cpl`` settles the oldest one. Targets that the engine reports lost owe
nothing. Once no entry of a Sync is left, the unit sends a DVM Complete snoop
to the originator alone (ACADDR 0, the Sync's ACPROT), and the Sync closes when
that snoop is done. The Sync of a quarantined originator closes without it,
but only after its entries are gone, so a target never owes more than three.

Every entry has a timer that starts in the cycle after the Sync snoop is done.
In a cycle in which ``i_port_wait`` of the target is high, the timer pauses
instead of counting, up to SNOOP_TIMEOUT paused cycles. In a cycle in which
``i_ar_wait`` of the target is high, the timer stands still without using up
any of those paused cycles, and these cycles have no cap. An entry whose timer
has counted DVM_TIMEOUT cycles without its DVM Complete is settled, and the unit
queues a DVM_TIMEOUT event for it. With no pause, a DVM Complete taken
DVM_TIMEOUT cycles after the snoop engine's ``o_dvm_done`` is on time, and one
taken a cycle later counts for the next entry, if there is one. Events leave
one per cycle, and a Sync does not close while one of its events waits. A
quarantine of the target settles all its entries at once, without an event.

The snoop engine takes a DVM snoop when none is open and sends it to every
target as soon as the port is idle, ahead of any coherent snoop waiting for
that port. A two-part message sends its second part next, so no other snoop
reaches the port between the parts. A DVM snoop is timed, quarantined and
withdrawn like a coherent one. Its CRRESP is not checked, and CD beats after a
DataTransfer are counted for the timeout and dropped. A timeout event of a DVM
snoop carries ID 0 and the part's ACADDR. Coherent snoops to other ports go on
meanwhile.

.. list-table:: DVM snoop interface of ``zci_snp``
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Dir
     - Meaning
   * - ``i_dvm_valid``, ``i_dvm``
     - in
     - DVM snoop (``dvm_snp_t``), taken when ``o_dvm_ready`` is high
   * - ``o_dvm_ready``
     - out
     - no DVM snoop is open
   * - ``o_dvm_done``
     - out
     - pulse, every target has answered every part, timed out or left the
       snoops
   * - ``o_dvm_lost``
     - out
     - with ``o_dvm_done``, the targets that did not answer every part

Tracker and memory interface
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Memory reads and writes are whole lines of four beats with the tracker index as
AXI ID. A read accepted in cycle N has ARVALID in N+1, and one AR can issue per
cycle. Each R beat is written into line buffer line ``trk`` and pulsed to the
tracker as ``mem_rbeat_t`` one cycle after its handshake. For a write, the
memory interface stages the line from the line buffer (two lines at a time) and
sends W beats only after the line's AW, with the stored strobes. A B response is
pulsed as ``mem_b_t``.

Line buffer
~~~~~~~~~~~

The data of a slice sits in two banks by beat parity, each a ``zci_ram_1r1w``
of 128 words. Beats 0 and 2 of every tracker are in bank 0, and beats 1 and 3 in
bank 1. Each bank takes one write and one read per cycle, so a slice serves two
writes and two reads in a cycle when they fall in different banks.

A write stores the bytes whose strobe is set, ORs the strobes into the stored
ones, ORs its error flag into the beat's flag and sets the beat's valid bit. A
write with ``fill`` set stores only the bytes whose stored strobe is still
clear. The snoop engine sets it for every CD beat, so that the W data of a
partial WriteUnique, moved in first, survives the CD merge. The memory interface
sets ``err`` from RRESP, and the flag comes back with every response read. The
three write sources (memory interface, snoop engine, arbiter) are picked round
robin in each bank. The snoop engine's ready tells whether it would win the bank
of its beat, whatever its valid, so that its CD write and that ready do not
form one path through both units.

Response return has one read port per bank, and the memory interface reads the
data of its writes through the same banks. In a bank, a memory read wins once it
has waited one cycle. The ready of a response read does not depend on its valid,
which keeps the port pick in response return short. Read data appears in the
cycle after the read is accepted, and a read and a write of one beat in one
cycle return the old beat. Every write is reported on ``o_wr_valid`` and
``o_wr`` of its bank for the read-data notices. The tracker pulses
``i_clear_valid`` when it retires or hands a failed eviction over, which clears
the strobes and error flags of its line. A clear and a write to one line in one
cycle keep the write, and a fill write in that cycle stores its whole beat.

Registers
~~~~~~~~~

The register file drives the port enables, the timeouts, the quota, the read
interleave switches, the QoS weights and age, and the quarantine state
``o_quar``. Fault events are pulses of ``flt_t`` from every port, the snoop
engine, both trackers and both filters, at most one per source per cycle. The
filters are the last two sources. A port event whose code is set in POLICY sets
the port's bit of ``o_quar`` in the next cycle. A pending release clears it in
the cycle after the port reports ``i_port_drained`` while neither slice reports
``i_walk_busy``, and never within two cycles of the quarantine, so that the walk
it started is seen. ``o_degraded_clear`` pulses one cycle after a write of 1 to
DEGRADED_CLEAR.

Every APB output comes from a register, so no APB input reaches an output in
the same cycle. In the first cycle of the access phase the register file reads
the addressed register and decides PSLVERR, and it raises PREADY with PRDATA
and PSLVERR in the second. A write takes effect in the PREADY cycle, together
with its side effects, such as a syndrome log pop or a RELEASE request. PRDATA
is 0 outside the PREADY cycle. The default of ``FLT_SRCS`` is the top level's
source count, every port, the snoop engine, both trackers, the barrier and DVM
unit and both filters, so that the unit synthesized alone is the real one.

Pipelines and cycle budget
--------------------------

Cycle 0 is the AR handshake at the port. The table gives the cycle in which
each step is valid on an idle fabric, with L the memory latency from the memory
AR handshake to the first memory R beat and d the snooped master's delay from
its AC handshake to the later of its CR and first CD beat.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - 1
     - AR at the head of the ACE port's input register, checker, decode and slot
   * - 2
     - request register valid at the arbiter, grant
   * - 3
     - allocation register valid at the tracker, CAM compare and tracker
       allocation in the same cycle
   * - 4
     - lookup valid at the filter, macro read
   * - 5, 6
     - macro output, per-way tag compare and SECDED check, per-way flags
       registered, hit, free and victim selection
   * - 7
     - filter answer and tracker decision
   * - 8
     - memory read or snoop request valid at its unit
   * - 9
     - memory AR valid at the memory port (miss)
   * - 9 + L
     - first memory R beat
   * - 10 + L
     - beat written into the line buffer and pulsed to the tracker
   * - 11 + L
     - completion to response return
   * - 12 + L
     - completion at the port
   * - 15 + L
     - first R beat valid at the requesting port
   * - 10
     - AC valid at the snooped port (hit in another cache)
   * - 10 + d
     - CR and first CD beat
   * - 13 + d
     - last CD beat at the snooped port
   * - 23 + d
     - first R beat valid at the requesting port, after the CD line is in the
       line buffer, the snoop result, the completion and the beat read

The miss takes 15 cycles plus L against the 18-cycle target, one of them in the
AR input register of the ACE port. The dirty hit takes 23 cycles plus d in this
count, and ``test_latency`` measures one cycle less, 22 cycles plus d, which is
the target with no margin, because the tracker completes only after the whole
line of CD is in the line buffer. Any stage added on that path misses the
target. A replayed lookup adds six cycles, outside these budgets.

Request path
~~~~~~~~~~~~

An AR or AW is checked and decoded in the port, takes a slot and is presented to
the arbiter one cycle later. On every port this starts in the cycle after the
handshake, from the head of the input register. Requests answered locally never
leave the port. The arbiter registers the grant, and the tracker allocates in
the cycle the allocation register is valid. Tracker allocation does not wait for
the CAM, so write data always has a line buffer line to move into.

Lookup pipeline
~~~~~~~~~~~~~~~

A tracker sends its lookup in its allocation cycle when the lookup register is
free, else through a staging register that also carries replays and chain heads.
The lookup carries the locks of its set at issue and the ways that the tracker
has marked to avoid. Because locks taken after issue are missing from that mask,
the decision adds the locks registered one cycle before the answer, the locks
taken by the lookup decisions of the two previous cycles, the lock taken by the
victim decision of the previous cycle and the way that the victim check weighs
in the same cycle, whether or not it takes it. The last one matters because a
quarantine that starts after the victim's answer can show that way free to a
later lookup. A free or victim way that is locked by then is not taken, and the
lookup replays. A hit in a way that is locked by then also replays. A victim
check has given that way to another line, and the filter still shows the old
line only because the new line's update has not been written yet, so an update
queued from the hit would land after the new line's update and remove it. After
the lock drops the line misses. A stale answer, a correctable error or a miss
with no usable way also replays. The answer of a tracker that waits on its
predecessor, or has entered the write-pending bypass, is dropped, and that
tracker sends its lookup again once it may start.

The lookup decision is registered before it reaches the entries, so an entry
applies it one cycle after the decision. The register has one copy for every
group of eight entries, and a copy is cleared outside its group so that synthesis
keeps the copies apart and no decision net drives all 64 entries. The direct
memory read and snoop are still issued in the decision cycle. A lock taken by a
lookup decision therefore shows in the registered locks two cycles after the
decision, which is why the decision and the victim check keep the locks of the
two previous lookup decisions. In the cycle an entry applies the decision, its
snoop, read, write, update, completion and retirement requests are held,
because the grant would read fields that the decision is about to change. The
requester of a snoop decided in the previous cycle is counted in the ports that
wait for snoops. Assertions check that in that cycle the entry is not looked up
again, gets no grant, read beat, bypass start or allocation, receives no snoop
or victim decision, and that no victim is taken on the way the decision locks.
They also check that no lookup decision locks a way that is locked and that no
two trackers hold the lock of one way.

The victim decision and the snoop result decision are applied by the entries in
their own cycle. The victim decision depends on the allocation of that cycle,
and the snoop result decision on the state of the tracker that it names, so
both arrive late in the cycle. Each group of eight entries receives its own copy of
both decisions, cleared outside the group as the registered lookup copies are,
and the entry selects are decoded from the copies, so no net of either decision
drives all 64 entries. Assertions check that the copy an entry receives equals
the decision in every cycle in which the decision names that entry, and that
the selects equal a decode of the decision itself.

Memory and snoop paths
~~~~~~~~~~~~~~~~~~~~~~

A decision may issue its memory read or snoop straight from the decision cycle
when that queue is empty. Otherwise the tracker raises a request, and a round
robin picker per queue (snoop, memory read, memory write, filter update,
completion, retirement) serves one tracker per cycle. Memory writes wait until
the write data is in the line buffer. A filter update that must follow a memory
write waits for that write's B.

Every round-robin picker (``zci_rr_pick``) finds the first request at or above
its pointer with a parallel prefix OR, which takes log2(N) levels instead of a
chain through all N requests. The same prefix marks the bits above the grant,
which is the pointer's next value. The tracker's first-one searches over its 64
entries (``trk_lowest``, ``trk_highest``) use the same prefix, and index
encodes and one-hot field selects are OR trees.

Response return
~~~~~~~~~~~~~~~

A completion comes from the completion queue, straight from a snoop result, or
straight from a memory R beat, one per cycle per slice. A completion carries
the line's response, RRESP[3:2] from the snoop result and RRESP[1:0] from the
transaction, and never a memory read error, whatever beat it is sent from. A
memory error reaches the port only through the error flag that the line buffer
keeps for each beat, so SLVERR goes out on the failing beat alone, as the
specification asks, and the requester still enters the filter.
Data is never copied. The port reads each beat from the line buffer of the tracker that holds it.
Response return picks, round robin for each slice and bank, one of the ports
whose registered beat read names that bank, and returns the data and the error
flag to that port in the next cycle. A port asks only for beats that a notice
has named, so a read waits only for other ports and for the memory interface. With
two banks, a slice can deliver two beats per cycle to the ports while the memory
interface reads dirty data for its writes.

RAMs and flops
--------------

All arrays over 4,096 bits, and the port write buffers, sit behind ``zci_ram_1p`` or
``zci_ram_1r1w``.

.. list-table::
   :header-rows: 1
   :widths: 22 22 30 26

   * - Array (per slice)
     - Words
     - Macros
     - Port use
   * - Filter ways
     - 16 x 2,048 x 39 bits
     - 16 ``fakeram7_2048x39``, one per way
     - one port, shared by lookups, updates, repairs and init
   * - Filter side array
     - 2,048 x 32 bits
     - 16 ``fakeregfile_128x64`` in one column, bits [63:32] unused
     - one read for lookups, one masked write
   * - Line buffer data
     - 2 banks of 128 x 128 bits, bank ``beat[0]``, address ``{trk, beat[1]}``
     - 4 ``fakeregfile_128x64``, two per bank
     - one read and one masked write per bank per cycle
   * - Port write buffer data (per port, not per slice)
     - 64 x 128 bits, address ``{line, beat}``, 16 lines of four beats
     - 2 ``fakeregfile_64x64``
     - one read for the write data mover, one write per W beat masked by WSTRB

.. list-table:: Filter way word
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - [27:6]
     - tag (address bits [39:18])
   * - [5:2]
     - presence, one bit per ACE port
   * - [1]
     - owner-unique
   * - [0]
     - poison
   * - [33:28]
     - Hamming check bits p1, p2, p4, p8, p16, p32
   * - [34]
     - overall parity
   * - [38:35]
     - zero

An entry is valid when any presence bit, its poison bit or its owner-unique bit
is set. Owner-unique with no presence bit marks a clean line that no cache
holds (see Degraded sets).

.. list-table:: Filter side word
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - [14:0]
     - pseudo-LRU tree of the 16 ways
   * - [15]
     - degraded flag of the set
   * - [31:16]
     - poison copy of way n in bit 16 + n

Every side-array write carries a bit mask. An update writes its way's poison
copy and, with ``touch``, only the tree bits on the path to its way. A repair
writes the degraded flag and the poison copy of the way it scrubs, and a walker
step writes the poison copies of the ways it rewrites and, in a clear walk, the
degraded flag. Two trackers working in one set therefore never overwrite each
other's bits.

The init engine writes one set of every way and side word per cycle after reset,
2,048 cycles in all, and the filter takes no lookup or update until it has
finished.

The following state sits in flops: the port write buffer strobes, the slot
tables with a four-bit present mask per read slot, the tracker state, the line
buffer strobes (256 x 16 bits) and error flags, the snoop
engine's request table and two-beat CD queue per ACE port, a one-line CD buffer
in each ACE port, the memory interface's two staged lines, the 16-entry
syndrome log, and in each slice the 32 exclusive monitors and the 64 records of
memory-update writes past their completion.

Area
----

The figures in this section come from the OpenROAD flow's synthesis at the
slow corner, read from its statistics and from ``syn/report.tcl``. ASAP7 maps
every flop to ``DFFHQx4`` (0.36 um2 each), so flops are about a third of the
area of a port. You can break one unit down by its submodules with
``make synth SYN_DESIGN=<unit> ZCI_KEEP="<modules>"``, which keeps the named
modules through mapping and reports each of them as a row. A unit mapped with
its submodules kept is somewhat larger than the same unit mapped whole,
because no logic is merged across the kept boundaries.

.. list-table:: One ACE port, submodules kept (``SYN_DESIGN=zci_ace_port``)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Module
     - Cells
     - Flops
     - Area (um2)
     - Share
   * - ``zci_port_rd`` without its slot table
     - 56,603
     - 4,299
     - 6,257
     - 45%
   * - read slot table (``zci_slot_table``)
     - 2,389
     - 322
     - 319
     - 2%
   * - ``zci_port_wr`` without slot table and data steering
     - 24,437
     - 2,150
     - 2,908
     - 21%
   * - write slot table (``zci_slot_table``)
     - 2,505
     - 512
     - 387
     - 3%
   * - ``zci_port_wdata`` without the buffer
     - 6,064
     - 961
     - 812
     - 6%
   * - write buffer (``zci_wbuf``, five lines in flops)
     - 15,981
     - 3,029
     - 2,235
     - 16%
   * - ``zci_port_flt``
     - 4,476
     - 907
     - 671
     - 5%
   * - ``zci_ace_snoop``
     - 2,919
     - 583
     - 429
     - 3%
   * - Total
     - 115,376
     - 12,764
     - 14,019
     -

The same port mapped whole has 108,996 cells, 12,185 flops and 13,174 um2.

Nearly half of an ACE port is its read unit, and most of its cells are logic
rather than state. Each of the 19 read slots selects its four beat valid bits
from the 256-bit line buffer vectors of both slices, which takes far more
cells than the unit's 4,621 flops need. Replacing the vectors by beat notices
removes this selection. The slot tables themselves are small, about 5% of the
port for both channels together.

The table was measured with a write buffer of five lines of data and strobes in
flops (2,880 bits, 16% of the port). The RTL keeps the 16 lines of data in the
register-file macro behind ``zci_ram_1r1w``, and the buffer's flops are the
strobes (1,024 bits) and the line state.

The tracker synthesized alone had 270,358 cells before its CAM became a module
of its own (``make synth SYN_DESIGN=zci_trk``), and outside its 64 entries it
was mostly line comparators. These now sit in ``zci_trk_cam``, which you can
map alone with ``make synth SYN_DESIGN=zci_trk_cam``. Mapped whole it has
42,545 cells, 2,240 flops and 5,963 um2. The table breaks it down by search,
mapped with each search kept as a module of its own
(``make synth SYN_DESIGN=zci_trk_cam ZCI_KEEP=zci_trk_cam_line``). That mapping
keeps bit 0 of every record, which the whole mapping removes because no search
reads it, so it has 64 flops more.

.. list-table:: Tracker CAM by search, searches kept (``SYN_DESIGN=zci_trk_cam``)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Search
     - Lines compared
     - Cells
     - Area (um2)
     - Share
   * - allocation
     - 64
     - 2,983
     - 443
     - 7%
   * - second line
     - 64
     - 2,983
     - 443
     - 7%
   * - snoop
     - 64
     - 2,983
     - 443
     - 7%
   * - write cancel, four ports
     - 4 x 64
     - 11,932
     - 1,773
     - 29%
   * - record allocation
     - 64
     - 2,983
     - 443
     - 7%
   * - record B, four ports
     - 4 x 16
     - 3,016
     - 447
     - 7%
   * - record snoop
     - 64
     - 2,983
     - 443
     - 7%
   * - records (2,304 flops), free-tracker picks, links and encoders
     -
     - 10,644
     - 1,588
     - 26%
   * - Total
     -
     - 40,507
     - 6,024
     -

A search of 64 lines maps to about 2,980 cells. The whole CAM compares 21,120
bits in every cycle and maps them to 20,723 XNOR and XOR gates. The four
cancel searches are the largest group, and they stay parallel for the reason
given under Write cancel.

Every line search of the CAM starts at an input port and ends at an
output port, which the port budgets leave no time, so the CAM alone reports a
negative worst setup slack (-613.9 ps mapped whole, -693.3 ps with the
searches kept, before the free-tracker picks were registered). The path itself
is short. With the searches kept, the longest takes 643 ps, from the allocation
line to the link index, including the buffers for the line's fan-out to three
searches. In the tracker these paths run from the entry registers or the
allocation input into the entries, where the receiving 60% of the period
leaves about 690 ps for the entry's load select and the fan-out to 64
entries.

With the picks registered, the CAM mapped whole (``make synth
SYN_DESIGN=zci_trk_cam``, slow corner, before placement) has 43,211 cells,
2,390 flops and 6,088.1 um2. Its worst setup slack is -570.6 ps, on the
allocation line to ``o_pred_valid``, a search from port to port as above. The
worst path between its own registers is the pick loop, 668 ps from the
registered allocation group through the next pick into ``highest_r``, at
+1,485.2 ps. The eviction input reaches the pick registers in 533 ps and a
retirement in 519 ps, at +730.4 ps and +745.5 ps after the 40% of the period
that the budget of that run left outside. The valid flags now reach an output only
through the snoop match.

The timing report of a unit also lists the worst paths between the unit's own
registers, because the input budgets make a path from a port the worst into
most endpoints and would hide them. These internal paths are timed as they are
at the top level. The table compares the tracker at its default slice before
and after the eviction room was taken from the counters alone and the victim
and snoop result decisions were copied for each group of 16 entries
(``make synth SYN_DESIGN=zci_trk``, slow corner, before placement). The report
lists each endpoint under its worst path only and shows 20 groups, so a group
that is hidden or missing is given as the bound that the list sets.

.. list-table:: Tracker alone at slice 0 (``SYN_DESIGN=zci_trk``)
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Before
     - After
   * - Worst register-to-register setup slack
     - +7.8 ps
     - +437.9 ps
   * - ``u_decide.o_evict`` to ``snoop_type_r``
     - +7.8 ps
     - at least +598.7 ps
   * - ``valid_r`` to ``avoid_r``
     - at least +440.8 ps
     - at least +592.9 ps
   * - ``valid_r`` to ``lkp_pending_r`` and ``lkp_busy_r``
     - at least +440.8 ps
     - at least +598.7 ps
   * - ``u_snoop.o_cmd`` to ``lock_r``
     - at least +36.3 ps
     - at least +598.7 ps
   * - Worst setup slack with the port paths
     - -692.6 ps
     - -429.9 ps
   * - Endpoints with negative slack, of the 20,000 worst
     - 3,737
     - 16
   * - Cells
     - 270,498
     - 269,544
   * - Area (um2)
     - 32,196.4
     - 32,134.4

Before the change the worst path ran from the allocation input through the
victim compare into the victim decision, and from there over one net of fanout
128 into every entry. After it, the worst path from a port is ``i_quota`` to
``o_port_next_ok``, which passes through the unit from port to port and had no
time under the 40/60 budget of that run, and the worst internal path runs from an entry's
transaction type into the per-port tracker counts.

The whole design was last timed (``make synth-hier``) before this change. It
found ``valid_r`` to ``avoid_r`` at -81.9 ps, ``valid_r`` to ``lkp_pending_r``
at -59.4 ps, ``u_snoop.o_cmd`` to ``lock_r`` at -0.3 ps, ``u_decide.o_evict`` to
``snoop_type_r`` at +7.8 ps and ``valid_r`` to ``lkp_busy_r`` at +9.3 ps, each
the worse of the two slices. The worst path, printed in full, was in the second
slice, which is mapped on its own with ``SLICE`` set to 1. The first slice of
that run has the cell count, flop count and area of the Before column, so the
``valid_r`` groups can only have been negative in the netlist of the second
slice, which the unit run at its default slice does not map.

The second slice was therefore also synthesized alone after the change
(``make synth SYN_DESIGN=zci_trk VERILOG_TOP_PARAMS="SLICE 1"``). It has 269,765
cells and 32,213.4 um2, a worst register-to-register setup slack of +370.9 ps
(from an entry's transaction type into the per-port tracker counts) and, with
the port paths, -430.6 ps on the same ``i_quota`` path as slice 0, with 16
negative endpoints of the 20,000 worst. None of the five groups above is among
its 20 worst register-to-register groups, so each is at +682.4 ps or more. The
second slice was not synthesized alone before the change.

The port checks now use the registered QUOTA, so the ``i_quota`` paths are
gone. Under the budgets of this release the tracker at slice 0 alone (``make
synth SYN_DESIGN=zci_trk``) has 271,035 cells, 20,950 flops and 32,514.6 um2, a
worst register-to-register setup slack of +352.9 ps and no port-to-port path.
Its worst setup slack is -479.9 ps, from ``i_alloc_req`` into the CAM's
allocation pick, with 6,548 of the 20,000 worst endpoints negative, and its
ten worst path groups all start at ``i_alloc_req``. That net feeds every entry
and the CAM and has no buffer tree in the synthesis netlist, so the BUFx2 that
drives the input takes most of the path.

Trackers
--------

Classes and quotas
~~~~~~~~~~~~~~~~~~

Each slice has 64 trackers. Four are kept for memory-update writes from ACE
ports and four for back-invalidations. A normal request is allocated only while
the free trackers exceed the unused part of both reserves, so at most 56 normal
trackers are in use. A memory-update write may take any tracker except the
unused eviction reserve, and an eviction any tracker except the unused
memory-update reserve. Normal requests take the lowest free index and evictions
the highest. The per-port quota (register QUOTA, 32 after reset) limits the
normal trackers one port holds in one slice.

The lowest and the highest free tracker are kept in registers in the CAM. They
are picked one cycle ahead from the free trackers of the next cycle, that is
after this cycle's allocation, eviction and retirement. The eviction is decided
late in the cycle, so each group of eight trackers is picked with and without
it, and the eviction selects inside each group, ahead of the choice of the group
and the index encoder. The retirement grant enters ahead of both levels, so the
tracker's latest decision runs through the whole two-level pick into the pick
registers. That path is timed in the whole design (``make synth-hier``), where
no tracker path has less than 272 ps of slack. The allocation cycle therefore starts at these registers, and
no search over the 64 valid bits lies between an entry's valid flag and the
entries that the allocation or eviction loads. The eviction takes the
registered highest pick unless the allocation of the same cycle takes that
tracker, which happens only when a single tracker is free. Assertions compare
both picks and the allocation index with a search of the valid flags in every
cycle, and the proofs check the same as an invariant.

The allocation and eviction enables reach the entries through one copy for
each group of eight entries, gated by a registered flag that tells whether the
pick lies in that group. The CAM flags of the allocation (link, bypass and
direct lookup) are copied in the same way. A copy therefore differs between
groups, so synthesis keeps the copies apart and no such net drives all 64
entries. None of the copies adds a cycle, so every entry sees the allocation,
the eviction and the decisions in the same cycle as before.

The room for an eviction is computed from the counters alone for each kind of
allocation in the same cycle, and the allocation only selects one of the three
flags, so no arithmetic lies between the allocation register and the victim
check. Each flag requires a free tracker to be left after the allocation, so the
free-tracker picks are not consulted for the room. An assertion checks that an
eviction tracker is free whenever the room flag is set.

Flow of a tracker
~~~~~~~~~~~~~~~~~

A tracker is allocated, links into its line's chain, looks up the filter once it
heads the chain, and acts on the answer. The decision locks the way it will
write, then issues any snoop, memory read, memory write and filter update, and
its completion. The flows by type, and what the filter holds afterwards, are
given in the interface specification, section "Outcome at the ports". The
tracker holds the line until its release point, then retires once its
completion has been delivered and RACK or WACK, where owed, has arrived. A
WriteBack, WriteClean, WriteEvict or Evict from an ACE port retires as soon as
response return has taken its completion, which is after its memory B and filter
update. A way
lock is dropped when the tracker's filter update has been written, at its
memory B when it has no update, or with its snoop result when it needs
neither. A degraded-set rebuild keeps its lock until the final entry has been
written, even when an earlier update has cleared the victim from the way.

Upgrades, cache maintenance and unique writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CleanUnique and MakeUnique follow the read path. They snoop the other holders
with CleanInvalid or MakeInvalid, and on a miss they take a free way or a victim
like ReadShared. Their completion has no data, and the filter update enters the
requester alone as owner-unique. CleanShared, CleanInvalid and MakeInvalid snoop
the other holders and write the entry the snoop leaves. WriteUnique and
WriteLineUnique snoop with CleanInvalid and MakeInvalid, then write the line
buffer to memory, and they clear owner-unique and, for a whole line, poison.

The W data of a WriteUnique is moved into the tracker's line buffer line at
allocation, like that of any write. The snoop engine writes every CD beat with
``fill`` set, which stores only bytes that no write has stored yet. The W bytes
therefore win over CD data in either arrival order, and the memory write sends
the merged line with the union of the strobes. A unique write waits for any
open write-pending wait before its memory write, so the merge with a bypassing
WriteBack happens in memory. Every one of these types answers only after the
memory B of the writes it caused, because the completion is held while a memory
write or filter update is open.

Failed evictions
~~~~~~~~~~~~~~~~

An eviction tracker fails when a holder of an owner-unique victim times out or
answers CRRESP Error, when a dirty holder answers CRRESP Error, when the memory
write of the victim's dirty data fails, or when a bypassing write it waits on
fails or is cancelled. It then keeps its line and sends an allocating lookup for
it. That lookup can be answered while the requester's update of the victim way
is still queued, so the filter still holds the failed line there. Because the
requester holds the lock of that way, the lookup replays until the update has
been written, and the failed line then misses. A hit or a free way gets the
poisoned entry at once. A full set sends the answer through the victim compare,
and the decision writes the poisoned entry into the victim way and hands the
victim's line, presence and owner-unique bit to the same tracker, which snoops
the holders with CleanInvalid as a new eviction. The hand-over clears the
tracker's line in the line buffer, because the victim's CD beats are written
with ``fill`` and would otherwise leave the failed line's data in place. A
retirement waits a cycle when it meets that clear. No second tracker is needed,
so four eviction trackers failing together against one port cannot stall the
slice. The chain of hand-overs ends, because each round poisons one more way and
poisoned ways are never victims.

During a hand-over the tracker stands in the CAM for two lines. Its own line
field moves to the new victim at the decision, so requests for that line chain
behind it from the next cycle. The failed line is kept as a second CAM line with
its own tail mark until the tracker releases, so no request reads that line
before its poisoned entry has been written. The filter update takes its tag from
the second line until it has been written. When the lookup finds every way
poisoned, the entry is dropped with ``ALL_WAYS_POISONED``.

The memory write of a handed-over victim can fail while the hand-over's own
update is still open. The tracker then queues no poison update into its way,
which holds the line it handed over, and its next lookup enters the victim's
line as poisoned. That lookup replays while the tracker's own lock of the way is
held, so it misses once the hand-over's update has been written. In every
tracker a way lock is dropped only after all memory responses of the cycle have
been applied, so an error that queues a poison update in the cycle another
update lands keeps the way locked until the poison update is written.

Degraded sets
~~~~~~~~~~~~~

A snooping request that misses in a set whose ``degraded`` flag is set takes a
way like an allocating miss, and snoops every ACE port except the requester with
the snoop of its type. The snoop decision then writes the whole entry from the
answers, for every type, with ``hit_owner_unique`` taken as set for the
broadcast so that a port that times out or answers CRRESP Error poisons the
line. The ``lost_poison`` flag of the answer poisons the rebuilt entry as well.
The requester is never snooped, so the snoop decision adds an ACE requester only
for the shared reads, ReadUnique, CleanUnique, MakeUnique and CleanShared, which
can leave it a copy. A CleanShared requester is left out when a good answer had
WasUnique set, because the requester then holds nothing. After a ReadOnce,
CleanInvalid, MakeInvalid, WriteUnique or WriteLineUnique the entry holds only
the ports that kept a copy, and it is written empty when none did. A CleanShared
or ReadOnce rebuild that names one port sets owner-unique when that port is the
requester or answered WasUnique, since either can hold the line UniqueClean
afterwards.

When the broadcast takes a victim, the decision first writes the new tag with no
presence bit, which removes the victim from the array before its eviction
tracker can retire.

A lost poisoned way poisons every later rebuild in its set, so an entry of that
set must not be dropped when a full-line write clears its poison. The decision
answers a ReadNoSnoop that misses in such a set with SLVERR at once, with no
memory read and no filter write. A full-line WriteNoSnoop that misses there is
rebuilt like a WriteLineUnique. It takes a free way or a victim, broadcasts
MakeInvalid to every ACE port except the requester, and the snoop decision
writes memory and then a clean entry with no presence bit. The broadcast is
needed because the lost way may have named a port that still holds the line,
and the clean entry would otherwise let a later ReadUnique take the line
unique without a snoop. When every way of the set is poisoned, the write goes
to memory without a snoop or an entry. An exclusive one over a victim holds back its
EXOKAY and monitor clear until the victim check takes the way, like any
broadcasting exclusive write. When a
full-line WriteUnique or WriteLineUnique, or a full-line WriteNoSnoop that hits
a poisoned entry, leaves no holder in such a set, the update writes the entry
with owner-unique set and no presence bit. A MakeUnique always leaves its
requester in the entry. The decision
passes ``lost_poison`` on to the snoop decision of a full-line unique write in
its ``hit_poison`` field, which such a write does not otherwise read. A failed
memory write of the clearing write poisons that entry again.

The broken way of a set whose lost way held poison keeps its poison copy, so it
is never free and never a victim, and its uncorrectable word stays until reset.
Every clear walk keeps that set degraded, and the set holds at most 15 entries,
so the rule of such a set lasts until reset.

Write cancel
~~~~~~~~~~~~

An ACE port pulses ``i_wcancel_valid`` with the port and line of a
memory-update write that it cancelled before the write entered the fabric.

.. list-table::
   :header-rows: 1
   :widths: 26 10 16 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_wcancel_valid[NUM_ACE]``
     - in
     - logic
     - pulse, a write of the port was cancelled
   * - ``i_wcancel[NUM_ACE]``
     - in
     - ``wcancel_t``
     - the port and line of the cancelled write

Each tracker compares the line with its own and records the port, so a slice
acts only on its own lines. A tracker whose write-pending wait names that port
ends the wait as if the bypassing write had returned a memory error. It answers
SLVERR, poisons the line, and logs ``MEM_WRITE_ERROR`` on channel W naming the
writer. The record is kept for the tracker's whole life, because the cancel can
arrive before the snoop result that starts the wait.

The four ports are searched in the same cycle, each against every tracker. The
search cannot wait in a queue for a shared compare, because the cancel has no
ready and a port can send one in consecutive cycles. A quarantine cancels every
incomplete write of the port one per cycle. With the W data timeout logged but
not quarantining (POLICY bit 18 clear) and WDATA_TIMEOUT at a few cycles, a
master that keeps sending WriteBacks without W data makes its port cancel a
write every few cycles or faster, limited by its five write buffer lines. Four
such ports can send more cancels than one search per cycle takes, so a queue of
any size could overflow and lose a cancel, and the tracker waiting for that
write would then never end its wait.

Memory-update writes past their completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once a memory-update tracker has retired, its port still answers snoops of the
line as write-pending until the B handshake. A snooping tracker must not wait
for such a write, because no tracker will bypass for it. Each slice therefore
keeps one record per ACE write slot (port, line, and whether it was a
WriteClean), written when response return takes the completion. A snoop issued
while a record of its line stands treats a write-pending answer of that port as
a write already in memory, as it does for a live tracker that has released the
line. A live tracker is counted only until its completion is taken, and from
then on only its record is. A finished bypassing write can wait for its chain
predecessor long after the port has taken its B, and the master may by then
have started a new write to the line. A WriteClean writer stays in the entry unless the snoop invalidates.

A record is dropped by the port's pulse for that B, and also by the allocation
of a tracker with the same port and write slot, or with the same port and line.
The completion reaches the port a cycle after it is taken, so the record is
always written before the pulse can arrive.

.. list-table::
   :header-rows: 1
   :widths: 26 10 16 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_mu_bdone_valid[NUM_ACE]``
     - in
     - logic
     - pulse, the B of a WriteBack, WriteClean or WriteEvict of the port was
       handshaken or dropped
   * - ``i_mu_bdone[NUM_ACE]``
     - in
     - ``wcancel_t``
     - the port and line of that write

Exclusive monitors
~~~~~~~~~~~~~~~~~~

Each slice has one ``zci_excl`` inside ``zci_trk_mon`` with four monitors for each
of the eight ports (valid, ID, line). An exclusive read sets a monitor of its
port: the one with the same ID and line if there is one, else the lowest free
one, else the one of the port that was set longest ago. Each monitor carries a
2-bit age, reset to its index. Every set, a reuse of the same ID and line
included, gives its monitor age 3 and moves each monitor of the port that was
younger down by one, so age 0 always marks the oldest. Two clear ports, one for
lookup decisions and one for bypassing writes and held exclusive writes, each
remove every monitor of a line in the same cycle without changing the ages, and
both are applied before a set of the same cycle.
The check of an exclusive write compares only the four monitors of its port.

The tracker decides exclusives at the lookup decision, where it heads the
line's chain. The check is made from the lookup pipeline one cycle before the
decision and registered, and the set or clear of a decision reaches the
monitors one cycle after it. The next tracker of the same line can only start
once this one has released the line, and its lookup then needs at least seven
cycles to reach its decision, so it always sees the result. A miss held for
its victim check counts as serialized at the lookup decision.

An exclusive WriteUnique that misses in a degraded set, or an exclusive
full-line WriteNoSnoop that misses in a set whose lost way held poison, is
held for its victim check after its monitor check has passed. The held decision gives it no EXOKAY
flag and leaves the monitors alone. Both come with the victim decision that
takes the way, and the clear then goes through the same clear request as that
of a bypassing write. The tracker keeps its line until that clear is taken.
When the victim check replays, the tracker drops any EXOKAY flag, looks the
line up again and is checked afresh against monitors that are still set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Type, exclusive
     - Decision
   * - ReadNoSnoop, ReadOnce
     - sets the monitor at every decision that is not replayed, errors
       included. A ReadOnce snoops with ReadShared, writes back the kept copy
       of a WasUnique holder as ReadShared does, and clears owner-unique when
       a holder keeps a copy.
   * - ReadClean, ReadShared
     - normal flow
   * - CleanUnique
     - passes when the requester is present in the masked entry, else fails
   * - WriteNoSnoop, WriteUnique
     - passes when the registered check found its monitor, else fails

A failing exclusive completes at once with OKAY and takes no lock, snoop,
memory access, filter update or monitor change. A passing one sets a flag in its
tracker, and the completion queue turns its OKAY into EXOKAY, so an error
response is never changed. A decision that is not replayed clears the monitors
of its line for the types listed in the interface specification, section
"Exclusive accesses". A WriteBack or WriteClean that bypasses clears them when
its bypass starts. That clear goes to the second clear port, where a round-robin
pick takes one waiting clear in every cycle, so a clear waits at most 63 cycles
and decision clears never hold it. The tracker waiting for the write does not
see it end before then, and an assertion in ``zci_trk_mon`` checks the bound.
The pick loads the clear port's register directly and is registered as the
grant, which reaches the tracker one cycle later. In that cycle the tracker
still requests, so the pick leaves out the tracker under grant, and the clear
is taken only once. The bound counts the wait up to the pick.

``o_port_wait[p]`` is a registered flag that is high while a tracker whose
requester is ACE port ``p`` has a snoop queued or issued and its result has not
arrived. ``zci_top`` ORs the flags of both slices into ``i_port_wait`` of the
barrier and DVM unit, which pauses the DVM Complete timers with it.

Line release points
~~~~~~~~~~~~~~~~~~~

A tracker releases its line only when every request it issued is finished. That
means its snoop result has arrived, its memory read has returned the last beat,
each memory write it issued has its B, its filter update is written and no
write-pending wait is open. The types below add a condition.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Tracker
     - Releases the line
   * - ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique, CleanUnique,
       MakeUnique, cache maintenance, WriteUnique and WriteLineUnique from an
       ACE port
     - on RACK or WACK, and not before the memory B of every write it issued
       (clean-on-share data, PassDirty data, dirty data taken by a CleanUnique)
   * - ReadNoSnoop, ReadOnce, any read from an ACE-Lite port
     - when its data is in the line buffer and its memory writes have their B
   * - WriteNoSnoop, any write or cache maintenance from an ACE-Lite port
     - when its memory writes have their B and its snoops are complete
   * - WriteBack, WriteClean, WriteEvict, Evict
     - when its memory write has its B and its filter update is written, not
       on WACK
   * - Back-invalidation
     - when the memory B of its dirty-data write has arrived, not when its
       snoops complete

A line released on RACK alone returns stale data when the memory port lets a
later read pass the write, so the B condition in the first row is required
(see Protocol models, counterexamples M1, M2 and M4). The same holds for the
eviction tracker (rule 8 below).

Same-line chain
---------------

Per line, the serialization order is the order of tracker allocation in the
home slice. At allocation the new line is compared with every valid tracker, as
registered in the previous cycle. If the youngest tracker of the line (the tail)
still holds the line, the new tracker is linked behind it and waits. Otherwise
it starts at once. The new tracker becomes the tail. A chained tracker starts
in the cycle after its predecessor releases, and only then is its lookup
answered. Every transaction type that enters a slice, a WriteNoSnoop included,
takes part in the chain, so a tracker is the only one working on its line.

An eviction tracker enters the chain of the victim line. A request allocated in
the same cycle as an eviction tracker does not see it in the CAM compare, and
the eviction tracker does not see the request. The victim compare below covers
this case.

The CAM is ``zci_trk_cam``. It compares a line with all 64 tracker lines in
one cycle, once for each of the following searches. It also holds the 64
records of memory-update writes past their completion (described under
Trackers) and searches them in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Search
     - Query and use
   * - allocation
     - the new line against every tracker line, for the tail to link behind
       and for the chain head that a memory-update write bypasses
   * - second line
     - the new line against the failed line that a hand-over tracker keeps
       until it releases
   * - snoop
     - the line of the snoop sent in this cycle, for the writes released ahead
       of the snooping tracker
   * - write cancel
     - the line of each ACE port's cancel, four searches
   * - record allocation
     - the new line against every record, to drop those of the same port and
       line
   * - record B
     - the line of each ACE port's B pulse against that port's 16 records
   * - record snoop
     - the line of the snoop sent in this cycle against every record

Bit 0 of a line is its slice, which every tracker line of the slice shares, so
the searches compare only the 33 bits above it. A cancel or a B pulse is
applied only when its own slice bit names this slice. The victim compare is a
line search of its own in ``zci_trk_decide``, and the way-lock searches compare
the set alone.

The same module picks the free trackers. A normal request or a memory-update
write takes the lowest free index and an eviction the highest, and an eviction
in the cycle of an allocation gets none when only one tracker is free. Each pick
is made in two levels of eight, from a free flag per group of eight trackers and
the first free tracker within each group. No carry or priority chain runs
across the 64 trackers, so every path through the CAM is one line compare and
one 64-way reduction.

The eviction candidate (the highest free tracker) loads the victim's payload in
every cycle, whether or not the eviction is taken, and only its flags wait for
the eviction decision. The payload of a free tracker is never read, so this
changes nothing that can be observed, and the late decision loads only the
flags of one entry. The CAM flags of the allocation (``bypass``,
``pred_valid`` and ``lkp_direct``) reach each entry masked by its own free
pick, so each flag drives one gate per entry.

Write-pending bypass
--------------------

The ACE port marks a CR as write-pending by comparing the snooped line with its
memory-update writes that are not answered locally, over the window given in the
interface specification, section "Write-pending snoops". The mark reaches the
tracker in the ``wpend`` mask of the snoop result.

The tracker sorts each write-pending answer from port p into one of two cases.

* The write was allocated ahead of the snooping tracker and has already
  released the line, but its B has not been taken. Its data is in memory, so the
  tracker does not wait. A WriteClean in this case counts as keeping a copy,
  with the end state given in rule 5.
* Otherwise the tracker records port p in its wait mask. It reads memory and
  sends its completion and filter update only after the write's memory B has
  been passed to it.

The write that the tracker waits for is started ahead of it. This happens when a
memory-update write from port p to the line is allocated while a holding tracker
of the line waits for port p, or when the write is already chained on the line
when the snoop result arrives. The bypassing write does no lookup and no filter
update. It writes memory, and its B is given to the port after its memory B.
That memory B, with its error bit, is passed to the waiting tracker, which then
clears port p from its wait mask. The following rules apply.

Rule 4
   The bypass is one-shot. Once the bypassing write's memory B has been passed
   on, port p is no longer in the wait mask. A later WriteBack from the same
   port is chained behind the waiting tracker like any other request.

Rule 5
   The waiting tracker applies the writer's end state in its own filter
   update, even for a type that otherwise leaves the filter unchanged
   (ReadOnce). A WriteBack or WriteEvict removes the writer. A WriteClean keeps
   it unless the snoop invalidates. The writer stays owner-unique after a
   ReadOnce snoop if the lookup found it owner-unique, and loses owner-unique
   after a ReadShared, ReadClean or ReadNotSharedDirty snoop, and so after an
   exclusive ReadOnce, which snoops with ReadShared. The interface specification gives no end
   state for a CleanShared snoop, so the tracker treats it as a ReadOnce
   snoop, because a CleanShared snoop leaves a clean copy as it is. The
   CleanShared then returns IsShared for the writer's copy. A WriteClean whose
   memory write fails leaves the writer without owner-unique.

Rule 7
   A write that enters the bypass leaves its chain. Its successors are relinked
   to its predecessor, and if it was the tail, the tail mark moves back to its
   predecessor. A request whose CAM compare matched the bypassing write as tail
   in the same cycle is linked behind that predecessor. Without this, a request
   that arrives after the bypassing write retires would start while the waiting
   tracker still holds the line (counterexample P3).

If the passed B carries an error, the waiting tracker answers SLVERR, poisons
the line and removes the requester from the entry. It does not read memory.

A bypassing write that has finished counts as already in memory. A later
tracker of the line that gets a write-pending answer from the same port, while
that write still waits for its chain predecessor, goes on to read memory at once
instead of waiting for a second bypass. A WriteEvict in the bypass writes
nothing and passes its completion to the waiting tracker at once. Completions of
bypassing writes are passed on one per cycle, so two that finish together are
held in turn. The lowest finished write is picked and registered, and its end
reaches the writer and the waiting tracker in the next cycle. The writer under
that pick is left out of the next pick, so the end is passed only once. In
this release the bypassing write is not unlinked from its chain as rule 7 asks. It keeps its place until its predecessor releases, which
keeps the order but holds a reserved tracker longer.

The ACE port helps here too. It does not start the B of a memory-update write
while a snoop of the same line is open at the port, and it marks a CR
write-pending when the write was pending at the AC handshake or at the CR
handshake.

Back-invalidation and the victim compare
----------------------------------------

A ReadClean, ReadNotSharedDirty, ReadShared or ReadUnique that misses takes the
free way when there is one. Otherwise it takes the filter's victim, after a
two-cycle victim compare. The decision holds the miss, reconstructs the victim
line from the victim tag and the set, and compares it with every valid tracker
and with the allocation of each of those two cycles. It also checks that no
tracker has locked the victim way since the lookup.

If the compare is clear and an eviction tracker can be taken, the eviction
tracker is allocated with the victim's presence and owner-unique bit. The miss
locks the way, queues the write of its new entry (its tag, the requester
present, owner-unique) and reads memory. The new tag therefore replaces the
victim in the array before the eviction tracker can retire, and the lock
protects the way until that write lands. The eviction tracker does no lookup. It
sends CleanInvalid to every holder of the victim, writes dirty data from CD to
memory, and does not update the filter.

Rule 6
   Before a way is replaced, the victim line is compared with every active
   tracker and with the request being allocated in the same cycle. Both halves
   are needed (counterexamples P1 and P2). On a match the way is marked to
   avoid and the lookup is replayed, so another way that qualifies is taken.
   When the victim way was locked or no eviction tracker was free, the lookup
   is replayed unmarked.

Rule 8
   The eviction tracker releases the victim line only after the memory B of
   its dirty-data write, not when its snoops complete.

Rule 9
   A lookup accepted in cycle N is stale for updates to its set accepted in N,
   N+1 and N+2. An update accepted in the answer cycle or later is not
   covered, and the answer may then name a way that another tracker has just
   locked. The answer is still safe because of rule 6, since a way that another
   tracker is replacing can no longer hold a line with an active tracker.

The victim compare stays in ``zci_trk_decide`` and is not shared with the
cancel searches. It is made in a fixed cycle of the decision pipeline and must
also cover the allocation of each cycle until the decision, and the lookup
pipeline can present a victim in every cycle.

An eviction that meets a pending WriteBack of the victim line waits for it
through the bypass, as a read does. When every way of the set is poisoned, the
miss completes with SLVERR and logs ALL_WAYS_POISONED. When every remaining way
is locked, the lookup is replayed with the avoid marks cleared. When a holder
times out on the eviction's CleanInvalid and the victim was owner-unique, the
victim line must be left poisoned, as for any other snoop timeout on an owner.

Faults inside a slice
---------------------

The tracker raises POISON_READ, ALL_WAYS_POISONED, SNOOP_PROTOCOL,
MEM_READ_ERROR and MEM_WRITE_ERROR, and the snoop engine raises SNOOP_TIMEOUT
and CR_ERROR. The three snoop events name the snooped port, with the ID field
set to ``{slice, tracker}``. Poison is written by the
tracker's filter update in the following cases.

* A snoop times out on a port named owner-unique, or a port answers CRRESP
  Error with PassDirty or while named owner-unique. When that port was already
  out of snoops (``gone``), the tracker also logs POISON_READ for the request,
  because the port's SNOOP_TIMEOUT was logged only for the snoop that timed out.
* A memory write of dirty data (WriteBack, WriteClean, clean-on-share or
  PassDirty data) gets an error response.
* A bypassing write passes a memory error to its waiting tracker.

A port that answers CRRESP Error is kept in the entry as a holder, except on an
invalidating snoop. Every fault event must reach the syndrome log. A source whose
event queue is full stops taking work for that channel until the event is
logged. In the tracker each event is held by the tracker that raised it, and a
tracker with an event not yet logged does not retire. A tracker that carries W
data also retires only after its data move into the line buffer has finished,
so that a write whose data is dropped (WriteEvict) never lands in a reused
line.

A pending event in ``zci_trk_flt`` holds only its code and channel, and the
mask of snooped ports for SNOOP_PROTOCOL. The POISON_READ of a snoop result
waits in the slot of the lookup's event, because a tracker that logs an event at
its lookup sends no snoop. The fault picker takes the line, the port and
the ID from the tracker's state in the cycle it logs the event, so a tracker
must keep them from the raise of an event until it is logged. A live tracker
changes its line only at a hand-over, which the victim check of the eviction
tracker's own lookup makes, so an eviction tracker with an event waiting does
not request a lookup. The lookup that a failed write, a cancel or a lost snoop
answer starts is requested from the next cycle, in which any event raised with
it already waits, and no other lookup or victim check of that tracker is in
flight then. Because a tracker with an event waiting does not retire, neither
an allocation nor the eviction candidate's payload load reaches it. An eviction
tracker's event names the port that passed the dirty data, which no longer
changes once its snoops have finished. Keeping the line, port and ID in each
pending event instead would take 45 flops per tracker, 2,880 in a slice.

A tracker can wait on the pending writes of several ports, so it keeps one
cancel event per writer, and the picker logs them from the lowest port up, each
naming its own writer. In the same way, every snooped port that keeps a copy
under an invalidating snoop gets a SNOOP_PROTOCOL of its own, logged one per
cycle from the lowest port up. The assertions ``a_event_line_kept``,
``a_event_port_kept`` and ``a_event_logged_fields`` of ``zci_trk_flt`` compare
every waiting and logged event in simulation with the fields captured when it
was raised.

Deadlock rules
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Where it is enforced
   * - 1. W beats of an accepted AW never wait for a tracker.
     - ``zci_port_wr`` and ``zci_wbuf``. An ACE port takes an AW from its AW
       register only when its write buffer has room for all the lines the
       burst touches, and keeps the last of its 16 lines for memory-update
       writes. Non-snooping ACE bursts over four lines are answered SLVERR
       (WRITE_TOO_LONG). Local answers drain W without storing it.
   * - 2. Four trackers per slice are reserved for memory-update writes and
       four for evictions, and a per-port quota applies.
     - ``zci_trk`` (``o_can_alloc_normal``, ``o_can_alloc_mu``,
       ``o_port_ok``, ``o_port_next_ok``), ``zci_arb`` (check select,
       memory-update writes pass a full quota),
       ``zci_port_wr`` (memory-update writes pass earlier writes to other
       lines).
   * - 3. Trackers are allocated at arbitration even when they wait in the
       chain.
     - ``zci_trk`` allocation, with the mover in ``zci_arb_mover`` moving W
       data into the line buffer at once.
   * - 4. Every tracker owns its line buffer line.
     - ``zci_lbuf`` is indexed by tracker, so CD and memory R beats always have
       a destination and wait only for the shared write port.
   * - 5. Snoop answers of a master must not depend on its own requests.
     - A master that breaks this is caught by the snoop timeout in ``zci_snp``.
   * - 6. Every wait on an outside master is bounded.
     - Snoop timeout in ``zci_snp``, RACK, WACK, R and B acceptance timeouts in
       ``zci_port_ack`` and ``zci_port_wait``, the W data timeout in
       ``zci_port_wdata`` and the DVM Complete timeout in ``zci_bar_dvm``.
   * - 7. One snoop is open per ACE port.
     - ``zci_snp`` sends a port its next AC only when the port is idle, and
       ``zci_ace_snoop`` takes a snoop only when the previous one has finished,
       CD included.

Two more rules close the deadlock cycles DR-1 and DR-2 of the design review. A
tracker waits for a write-pending write's memory B and never for its WACK. An
ACE port holds a line-holding request while an earlier same-ID request of that
channel is open in the other slice.

Protocol models
---------------

Two rumur models in ``dv/murphi`` check the protocol at the smallest size at
which requests collide. ``make model`` builds and runs both, with a limit of
five minutes each. Each fix found by the models has a constant at the top of its
model, and setting it to false reproduces the counterexample.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Run
     - States
     - Time
   * - ``zci_msg``, defaults
     - 703,236
     - 15 s on eight threads, with the other cores loaded by builds
   * - ``zci_msg``, FIX_CLEAN_SHARED_OWNER = false
     - fails (M5)
     - under 2 s
   * - ``zci_msg``, FIX_RELEASE_ON_B = false
     - fails (M1)
     - under 2 s
   * - ``zci_msg``, FIX_DROP_QUARANTINED_WB = false
     - fails (M3)
     - under 2 s
   * - ``zci_pipe``, defaults
     - 164,776
     - 120 s with ``make model`` at a load average of 47 on eight threads
       (68 to 125 s seen)
   * - ``zci_pipe``, FIX_VICTIM_ACTIVE and FIX_VICTIM_ALLOC = false
     - fails (P1)
     - under 1 s
   * - ``zci_pipe``, FIX_VICTIM_ACTIVE = false
     - fails (P2)
     - under 2 s
   * - ``zci_pipe``, FIX_VICTIM_ALLOC = false
     - fails (P1)
     - under 2 s
   * - ``zci_pipe``, FIX_BYPASS_UNLINK = false
     - fails (P3)
     - under 20 s

The state search of the pipeline model takes about 13 s on an idle machine and
its liveness pass the rest. Without symmetry reduction it explores about 2.5
million states and the liveness pass does not finish within five minutes, so
its lines and masters are scalarsets. For readable traces of a failing run, use
``--symmetry-reduction off``.

Message model
~~~~~~~~~~~~~

``zci_msg`` holds two ACE masters with caches, one ACE-Lite master, the point
of coherency, memory and one line. Every message between them is explicit,
except that the AR request and its tracker allocation are one step. A message
that a state does not expect fails an assertion. Data is tracked by age (latest
store, one behind, older) rather than by value.

It covers ReadShared, ReadClean, ReadUnique, CleanUnique, MakeUnique,
CleanShared, CleanInvalid and MakeInvalid from the ACE masters, ReadOnce,
partial WriteUnique, WriteLineUnique, CleanShared, CleanInvalid and MakeInvalid
from the ACE-Lite master, WriteBack, WriteClean, Evict, RACK and WACK. It includes the CleanUnique race
with the loser's ReadUnique, MakeUnique against a dirty copy, the write-pending
race in both orders, the bypass, a snoop timeout with quarantine and poison, and
a memory port that lands writes in any order and lets reads pass writes whose B
is outstanding.

It checks single writer, that every valid copy holds the latest store, filter
inclusion, owner-unique consistency, that memory is current when no dirty copy
exists, that a ReadOnce returns a value that was the latest at some point of its
window, that no snoop reaches a master before its RACK, and liveness. Its covers
confirm the CleanUnique loser's reissue, the write-pending answer before and
after the WriteBack's allocation, a MakeInvalid snoop on a dirty copy, a partial
WriteUnique merged over dirty data, poison after a snoop timeout, a CleanShared
snoop that leaves a unique copy with owner-unique kept, and a CleanInvalid that
writes snooped dirty data to memory.

It leaves out more than one line, so DR-1 and the same-ID part of DR-2 are not
covered. It also leaves out ReadNotSharedDirty, ReadNoSnoop, WriteNoSnoop,
WriteEvict, barriers, DVM, exclusives,
CRRESP Error, memory error responses (DR-8), ECC, ReadOnce and WriteUnique from
an ACE master, and more than one open transaction per master.

The following was decided for the model where no earlier rule applied.

* A master has at most one open transaction to the line, across AR and AW,
  until it sends RACK or WACK, and does not store while a WriteClean of the
  line is pending.
* A master issues WriteBack or WriteClean only from a dirty state, Evict only
  from a clean state, and CleanUnique only from SharedClean or SharedDirty.
* A master makes its CleanUnique or MakeUnique store before it sends RACK,
  which keeps the store atomic with the transaction.
* The CleanUnique loser ends invalid, is still written into the entry as
  owner-unique, sends RACK, and must reissue ReadUnique.
* A snooped master with a dirty line always returns data, except on
  MakeInvalid. A clean holder may or may not return data on ReadShared,
  ReadClean and ReadUnique snoops, and both choices are explored.
* A write-pending answer for a WriteClean leaves the writer SharedClean after a
  ReadShared or ReadClean snoop, unchanged after a ReadOnce snoop and invalid
  after an invalidating snoop.
* A partial WriteUnique to a poisoned line is written and the poison is kept.
* A request of a quarantined port that completes writes its entry as usual,
  and the quarantine mask then turns an owner-unique entry naming that port
  into poison.
* A master stops answering only while a snoop is open to it, at most once per
  run. Its cache is then lost, its missing RACK or WACK times out, and its AW
  already accepted still enters the fabric.
* An ACE master issues CleanShared from Invalid, SharedClean or UniqueClean,
  and CleanInvalid or MakeInvalid only from Invalid. Cache maintenance leaves
  the requester's own line state as it is, and the master does not store until
  it has sent RACK.
* A snooped holder answers CleanShared by passing dirty data and may keep a
  clean copy. A unique copy that is kept stays UniqueClean, which the protocol
  allows and which is the harder case for the filter.
* A MakeInvalid that drops a dirty copy makes memory the line's value, since the
  dropped data is discarded by definition.

The message model gave rules 1 to 6.

Rule 1
   A coherent read or CleanUnique from an ACE port releases its line on RACK
   and only after the memory B of every write its tracker issued.

Rule 2
   A WriteBack or WriteClean that heads its chain after a snoop timeout has
   removed its port from the entry is answered and retired without a memory
   write, because it would overwrite newer data (M3). The tracker applies this
   to every memory-update write and Evict whose writer the entry no longer
   names.

Rule 3
   A WriteBack, WriteClean or Evict clears only the writer's presence bit, and
   owner-unique is cleared only when no holder is left. An Evict serialized
   after another port's ReadUnique must not clear that port's owner-unique bit,
   or a later snoop timeout on that port would not poison the line.

Rules 4 and 5 are given under Write-pending bypass.

Rule 6
   A CleanShared keeps owner-unique whenever the one holder left may still be
   unique: a snooped owner that keeps its copy, or the requester itself when it
   is the owner. In counterexample M5 the owner issues CleanShared while
   UniqueClean, the entry loses owner-unique, the owner stores, and when it
   later stops answering the line is not poisoned, so a partial WriteUnique is
   merged over stale memory with OKAY. The decision stage leaves the entry
   unchanged for a CleanShared with no other holder, and the snoop result keeps
   owner-unique when a snooped owner keeps its copy.

Pipeline model
~~~~~~~~~~~~~~

``zci_pipe`` models one slice cycle by cycle. It has two request trackers and
one eviction tracker, a filter set of two ways, three lines mapping to it, and
two ACE masters with ReadShared, ReadUnique, WriteBack and stores. Each rule
firing is one clock. It contains the chain with tail marking, allocation and
CAM compare against registered state, way locks, the lookup pipeline (accepted
in cycle N, answered in N+3 with the lock mask sampled at N, stale when an
update lands in N+1 or N+2), one update per cycle with priority over lookups
(tag writes first), pseudo-LRU victim choice, the eviction tracker, the release
points and the write-pending bypass. Snoops and memory are abstract. A request
issued to them completes in any later cycle, at most one completion per cycle,
in any order.

It checks single writer, that every read returns the latest store, that the
filter or the eviction tracker covers every valid copy, at most one tail per
line, at most one valid entry per line, no way locked by two trackers, that
memory is current when the slice is idle and no copy is dirty, and liveness. Its
covers confirm stale lookup answers, an eviction tracker snooping a dirty copy,
an eviction tracker waiting for a bypassing WriteBack, and a request chained
behind an eviction tracker.

It leaves out poison, so a victim is never skipped for poison and the case of
every way poisoned is not covered. It also leaves out ECC, the degraded flag and
the side-array poison copies, and its pseudo-LRU is one bit. The two reserved
pools are one eviction tracker, and a decision that needs it while it is busy
replays. Arbitration among ready trackers is fixed priority. RACK is taken in
the cycle of the response. WriteClean, ReadOnce and the ACE-Lite types are not
in this model, and two external completions never land in one cycle.

The following was decided for the model where no earlier rule applied.

* A lookup carries its lock mask from cycle N, and the decision in N+3 reads
  the array as it stood before that cycle's update write.
* A decision's updates are written in the next cycle at the earliest.
* A new tracker issues its lookup in the cycle after allocation at the
  earliest, and a chained tracker issues it only after its predecessor has
  released.
* The tag written at once into a replaced way has no presence bit, so the
  entry counts as invalid until the tracker's own update, and the lock protects
  the way in the meantime.
* A tracker allocated in the same cycle as an eviction tracker does not see it
  in its CAM compare, and the eviction tracker does not see the new tracker.
* The eviction tracker does no lookup. It takes the victim's presence bits and
  snoops every holder with CleanInvalid.
* A WriteBack at the head of its chain always hits in the filter. An eviction
  or invalidating snoop that meets a pending WriteBack waits for it through the
  bypass, so the entry cannot be gone first.

The pipeline model gave rules 6 to 9, which are given under Write-pending
bypass and Back-invalidation and the victim compare. Each counterexample is a
case of the test plan.

Formal proofs of the tracker
----------------------------

SymbiYosys checks the tracker's line chain, its victim compare and its
retirement on ``zci_trk`` itself, with the rest of the slice replaced by the
harness in ``dv/formal/zci_trk_formal.sv``. The harness sets the tracker count
and the two reserves through the parameters ``TRACKERS``, ``RESERVE_MU`` and
``RESERVE_EVICT``, which default to the package values. You run the checks with
``make prove``, which runs the tasks of ``dv/formal/zci_trk.sby`` two at a time
and fails on any result but a pass, including an error, a time-out and an
unreached cover.

Properties
~~~~~~~~~~

A tracker is a member of a line when it is valid and the line is its own line or
the failed line it keeps after a handover. An owner of a line holds it and no
longer waits for a predecessor. The harness keeps the allocation order of the
live trackers, so that "older" and "youngest" below are exact.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - One owner
     - Two trackers that share a line are never both owners.
   * - Waits behind holder
     - A tracker with an older member of its line that still holds the line
       holds the line itself and waits for its predecessor.
   * - Release at the head
     - A tracker stops holding its line only when, in the cycle before, it did
       not wait and no older member of the line held it.
   * - Link to the youngest
     - An allocation takes as predecessor exactly the youngest member of its
       line, when that member still holds the line, and no tracker otherwise.
   * - Victim untracked
     - When a victim way is taken, for an eviction or a handover, no tracker is
       a member of the victim line, the request allocated in that cycle is not
       of the victim line, and no tracker holds a lock on the victim way.
   * - One lock per way
     - No two trackers hold the lock of the same way of one set.
   * - Retirement
     - A counter per tracker counts the cycles since its allocation, and an
       immediate assertion checks, while the tracker is valid, that the count
       never exceeds ``RETIRE_LIMIT``. Every tracker is therefore granted
       retirement within ``RETIRE_LIMIT`` cycles of its allocation.

With ``CHECK_RELEASED_ALT`` cleared, the failed line of a hand-over tracker
counts for the victim property only while the tracker holds it. The harness
also asserts the invariants of the unbounded proof, and ``INVARIANTS`` turns
them off in the bounded tasks to keep those runs short.

The same chain, victim and lock properties are concurrent assertions in
``zci_trk_chain``, which ``zci_trk`` instantiates at its end (``a_one_owner``,
``a_waits_behind_holder``, ``a_release_at_head``, ``a_link_youngest``,
``a_victim_untracked_line``, ``a_victim_way_unlocked``,
``a_victim_not_allocated`` and ``a_one_lock_per_way``), so every unit and
top-level test checks them at the full size. In simulation the retirement
counter is ``a_retire_bound`` of ``zci_trk``, with a limit of 100,000 cycles.

Harness
~~~~~~~

The harness drives every input of the tracker from free values under these
assumptions.

* Allocations follow the arbiter's rules. A request takes a type that its port
  kind may send, and a normal request or a memory-update write is allocated
  only when the bit of ``o_can_alloc_normal`` or ``o_can_alloc_mu`` for the
  allocation of the cycle before was high in that cycle. The quota is the tracker count.
* Every line is in set 0 of slice 0 and differs from the others only in the
  low ``LINE_TAGS_W`` bits of its tag, so all trackers compete for one set.
* The filter answers each lookup three cycles after it is taken. Its free way
  and victim way are never among the ways that the lookup masked, and the
  victim is never poisoned and lies in the same few lines.
* The answer agrees with a model of the filter entries of those lines. For
  each line the model keeps whether it has an entry, its way and its poison
  flag. Every filter update that the tracker sends writes the model, and an
  update of another line to the same way removes the line that was there. At
  reset the entries are free, but no two lines share a way. A hit needs an
  entry and names its way, and it is poisoned when the entry is. A victim is
  another line with an unpoisoned entry, in the way of that entry. A line with
  an entry may still miss, and its way may be offered as free, because a
  quarantined port can hide the entry. Without this model a miss could name
  its own line as the victim, and a victim could be the poisoned line that a
  hand-over keeps, neither of which the filter can do.
* An answer is stale when an update of the set was taken in any of the three
  cycles before it, as rule 9 states. When an answer that is not stale hides
  an entry, by a miss of its line or by offering its way as free, the model
  drops the entry, because the filter names a hidden entry again only after it
  is written. A poisoned entry is never offered as free, which the filter's
  poison copy ensures.
* The snoop engine, the memory interface and the ports answer only requests
  they were given. Memory returns four beats per read with the last flag on
  the fourth. A done pulse follows a completion, and RACK or WACK follows the
  done pulse of a line-holding request from an ACE port. W data is reported
  only for trackers that carry it. Every event names a tracker that exists.
* The other answer fields are free: presence and owner bits, degraded, stale and
  lost-poison flags from the filter, and kept, dirty, data, write-pending, error
  and time-out masks from the snoop engine. With ``WRITE_PENDING`` cleared no
  snoop answer is write-pending and no port cancels a write, so the bypass is
  never used.

For the retirement task, the harness also bounds every wait. A ready signal
is low for fewer than ``ANSWER_LIMIT`` cycles in a row, and an owed answer of
each kind (snoop result, read beat, memory B, done pulse, RACK, WACK, W data)
arrives within ``ANSWER_LIMIT`` cycles of the first one owed. The filter gives
no stale or corrected answer, no snoop answers write-pending, and no write is
cancelled, because each of those waits on a request the harness does not make.
Allocation stops after ``ALLOC_CYCLES`` cycles, so that the depth of the check
covers the whole life of every tracker.

For the retirement task the harness also offers a free way or a victim to
every lookup, and answers exactly from the entry model, because no port is
quarantined. A lookup then hits exactly when its line has an entry, unless the
set is degraded and has lost it, the poison flag of a hit is the entry's, and a
free way holds no line of the proof.

Results
~~~~~~~

The ``hazard_unbounded`` result holds in every cycle, and the other results
are bounded checks.

.. list-table::
   :header-rows: 1
   :widths: 14 34 16 36

   * - Task
     - Size
     - Engine
     - Result
   * - ``hazard``
     - 8 trackers, reserves 1 and 1, 4 lines in one set
     - ``abc bmc3``
     - No failure within 14 cycles of reset. The harness invariants are left
       out (``INVARIANTS`` cleared) to keep the run short. With them the task
       also passed to depth 14, in 288 s instead of about 50 s.
   * - ``hazard_unbounded``
     - 4 trackers, reserves 1 and 1, 2 lines in one set, no write-pending
       answer and no cancelled write
     - ``smtbmc`` with Bitwuzla, k-induction to depth 8
     - Proved in every cycle, together with every harness invariant.
   * - ``cover``
     - as ``hazard``
     - ``smtbmc``
     - Reaches an allocation with a predecessor (cycle 5), a release and an
       eviction (cycle 10), a hand-off to the next tracker in a chain
       (cycle 11) and a write-pending bypass (cycle 12).
   * - ``retire``
     - 3 trackers, reserves 1 and 1, 2 lines, allocations in the first 4
       cycles, every answer in the cycle it is owed, ``RETIRE_LIMIT`` 26
     - ``abc bmc3``
     - No failure within 32 cycles of reset, which covers the whole life of
       every tracker that the arbiter allocates, but not of an eviction
       tracker allocated after cycle 4. The hazard properties are checked in
       the same run, at this size.
   * - ``retire_unbounded``
     - as ``retire``, with no write-pending answer (``WRITE_PENDING``
       cleared) and ``CHECK_RELEASED_ALT`` cleared
     - ``smtbmc`` with Yices, k-induction to depth 28
     - Not proved. The base case passes to depth 28 with every invariant, and
       the induction step fails on the retirement bound (see Unbounded
       retirement). The task is not in the default ``PROVE_TASKS``.

``make prove`` runs all four tasks, two solver processes at a time, and all
four pass. At a load average of 19 to 21 on eight threads it took 345 s of
wall time. ``hazard`` finished after 126 s, ``hazard_unbounded`` after 187 s,
``cover`` after 238 s and ``retire`` after 344 s. The run is set by the
``retire`` engine, which starts last and takes about three minutes.

After the one-lock property was added, the three tasks were run again at a
load average of 16 to 26, as ``hazard`` alone (268 s) and then ``retire``
(886 s) beside ``cover`` (331 s), and all three passed. On the tracker before
the replay of a hit on a locked way, ``hazard`` fails that property at step
11, where a lookup hits a way that another tracker has taken as free, which the
harness allows because a quarantine can hide an entry. With that replay but
without the same-cycle victim way among the locks, it fails at step 12, where a
lookup takes as free the way that the victim check takes in the same cycle.

Depth 14 covers about ten cycles of traffic after the first allocation, which
is enough for chains of up to four trackers, evictions, releases and a bypass,
but not for a handover after a failed eviction or for a tracker that retires
and is allocated again. At eight trackers those cases are checked only in
simulation, by the concurrent assertions, and ``hazard_unbounded`` covers them
at four trackers. The ``retire`` task checks the same
properties to 32 cycles at three trackers, which is long enough for such cases,
but no cover shows that it reaches them.

Retirement limit
~~~~~~~~~~~~~~~~

The limit is the length of the longest flow at this size, 26 cycles from the
allocation to the retirement grant. It is made of four steps.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Allocation to the first filter answer
     - 4
   * - The answer is a miss whose victim is the line of a WriteBack allocated
       one cycle later, so the victim check replays the lookup, and the next
       answer comes
     - 8
   * - The next answer hits with another holder, and the snoop result is
       decided
     - 3
   * - The memory access, the filter update, the completion, the done pulse and
       the RACK or WACK, until the line is released and retirement granted
     - 11

A ReadNotSharedDirty whose first answer is a miss in a degraded set that has
lost the line's entry takes this flow, and so does a WriteLineUnique. The
replay marks the victim's way to be avoided, and the other line of the proof
stays in that way, so the check finds no flow with a second replay at this
size. With ``RETIRE_LIMIT`` 25 the task fails on the WriteLineUnique, and with
26 it passes.

A limit of 24 failed for two reasons, and neither is a fault of the tracker.
The harness let a miss name the line looked up as its own victim, which a
filter cannot do because a line with an entry hits, and that answer cost a
replay of 8 cycles. The limit was also two cycles below the flow above. The
entry model in the harness removes such answers. The counter also changed. It
now reads one in the cycle after the allocation and is checked only while the
tracker is valid, where it was before also checked in the cycle after the
retirement grant.

Unbounded proof
~~~~~~~~~~~~~~~

The ``hazard_unbounded`` task proves the hazard properties in every cycle by
k-induction (``smtbmc`` in prove mode, depth 8) at 4 trackers, reserves 1 and
1, and 2 lines in one set. The induction needs the invariants below, which the
harness holds as assertions, so the same run proves them. A run of the
``hazard`` task with them, outside ``make prove``, also passed to depth 14 at
8 trackers.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Invariant
   * - Chain
     - A waiting tracker holds its line, is not an eviction tracker and points
       at an older live member of its line that is no longer the tail there.
       Two waiting trackers never share a predecessor on one line. Every holder
       of a line except its tail has a waiting successor on that line, every
       held line has a holding tail, no two holders are tails of one line, and
       a holding tail is younger than every other member of its line.
   * - Order
     - The allocation order is a strict order among the live trackers. Only a
       request and an eviction tracker allocated in the same cycle are
       unordered, and those never share a line.
   * - Hand-over
     - A second line belongs to an eviction tracker and differs from its own
       line. While the tracker holds it, the model has no entry or a poisoned
       entry for it, and every update that the tracker has open or queued for
       it is poisoned.
   * - Counts
     - The free, eviction, memory-update and per-port counts equal the live
       trackers of each kind, and an allocation always finds a free tracker.
   * - Lookups
     - Each lookup from the pick register to the second victim stage belongs to
       a different live tracker, which holds its line and has its lookup busy
       flag set, and carries that tracker's line, type, port and flags.
   * - Decision
     - The registered lookup decision is addressed to exactly one live
       tracker, which holds its line, has its lookup busy flag set, neither
       waits nor bypasses, and has no lookup in any other stage. The decision
       is exactly one of a replay, a finished lookup and a hold for the victim
       check, and never a hand-over, a reinstall or a snoop result. The first
       victim stage is valid exactly when a hold is applied, and for the same
       tracker.
   * - Requests
     - A queued snoop, memory write or filter update and every owed snoop
       answer or memory B belong to a live tracker that is busy with them. A
       snoop sent straight from a decision is queued in the cycle in which
       its tracker applies that decision, so it may instead belong to that
       tracker, whose busy flag is set one cycle later. A
       tracker with a lookup, snoop, read, write or update open holds its line,
       and so does a tracker that waits for a write-pending write.
       A waiting tracker has no lock and no open snoop, read or update, and
       only a bypassing write has a write open while it waits. No two of a
       lookup, a snoop and a memory write are open together, except the lookup
       and the write of a bypassing write.
   * - Updates
     - A queued update names set 0, the tracker's own line or its second line,
       and an update of an eviction tracker is poisoned.

Only the lookup and decision groups name pipeline stages (``pick_r``,
``lkp_r``, ``a1_r`` to ``a3_r`` of ``zci_trk_lookup``, the two victim stages
and the registered decision ``lkp_cmd_valid_r`` and ``lkp_cmd_r`` of
``zci_trk_fanout``). The registered locks, the
lock notes and the registered victim compare have no invariant of their own.
The depth of 8 spans the lookup from the filter request to the victim take, so
the induction sees them computed from states that meet the invariants. If a
stage is added to the decision or to the lock mask, you must give it
invariants as for the registered decision, or raise the depth by one for each
added cycle. Every other invariant names tracker state only.

When the lookup decision was first registered, the induction step failed on
the queued-snoop invariant, which then still required the snoop busy flag. A
bounded run from reset at the size of the task, with every invariant, failed
on the same assertion within 10 cycles, after a hit with another holder sent
its snoop straight from the decision. The invariant was wrong and the tracker
was not, because the snoop engine answers no earlier than the cycle after it
takes the request, in which the busy flag is set. The invariant now allows that cycle, and the
decision group was added, after which the task closes again at depth 8.

The covers show that the task is not vacuous. Run at its size and with its
invariants, outside ``make prove``, they reach an allocation with a
predecessor (cycle 5), a release and an eviction (cycle 10) and a hand-off to
the next tracker in a chain (cycle 11). The bypass cover cannot be reached
there, because no answer is write-pending.

The task leaves out two cases that the bounded tasks keep, so the hazard
properties are not proved unbounded for them.

* No snoop answer is write-pending and no write is cancelled
  (``WRITE_PENDING`` cleared), so the write-pending bypass is never used. The
  invariants then also assert that the bypass stays idle.
* The victim check is proved against the second line of a hand-over tracker
  only while the tracker holds it (``CHECK_RELEASED_ALT`` cleared). After its
  release the tracker keeps that line in its CAM entry until it retires, and
  the victim compare does not look at it. The ``hazard`` task still checks the
  stricter form to depth 14.

Each property was shown to fail on a broken copy of the RTL, outside the
repository, with the ``hazard`` task. The copies were run with the free filter
answers of an earlier harness and again with the entry model. The table gives
the cycle of the first failure.

.. list-table::
   :header-rows: 1
   :widths: 40 24 18 18

   * - Change
     - Failing property
     - Free answers
     - Entry model
   * - No predecessor at allocation
     - Link to the youngest
     - 5
     - 5
   * - Victim compare without the live trackers
     - Victim untracked
     - 10
     - 10
   * - Victim compare without the allocation of the same cycle
     - Victim untracked (allocation)
     - 10
     - 10
   * - Victim check without the registered locks
     - Victim untracked (lock)
     - 12
     - none within 17
   * - A waiting tracker releases its line at once
     - Waits behind holder, release at the head
     - 7
     - 7

With the entry model the copy without the registered locks passed the
``hazard`` task to 17 cycles, and the ``retire`` task to 32 cycles at its size.

The ``hazard_unbounded`` task was run on two broken copies. On a copy in which
a waiting tracker stops waiting while its predecessor still holds the line,
its base case fails 6 cycles after reset, after three allocations of one line,
on the invariant that every holder except the tail has a waiting successor.
The ``hazard`` task fails the one-owner and waits-behind-holder properties on
that copy at cycle 7. The copy without the registered locks passes
``hazard_unbounded``, so at that size and without write-pending answers the
lock term is proved unnecessary for every property of the harness.

The decision itself checks every lock taken up to the cycle before it, through
``a3_locks_r`` and the lock notes. A lock that only the victim check can see
was therefore taken in the decision cycle, by the victim take of another
tracker on the same way. No update can reach that way between the two
answers, because an update needs a lock on the way that the first decision
would have seen, so both answers named the same victim line. That take has
moved an eviction tracker or the hand-over tracker onto the line, and the line
compare replays the lookup first. A filter
cannot give an answer that exposes the copy, and the harness offers none. The
lock term stays in the RTL as a guard, and ``a_victim_way_unlocked`` checks it
in simulation. The broken copy was run again after the lookup decision became
registered, and ``hazard`` to 17 cycles, ``hazard_unbounded`` and ``retire``
still pass on it.

Dropping only the wait condition from the release did not fail within 14
cycles, because the one tracker that can be done while it waits is a bypassing
write, which needs more cycles. The retirement check fails at a limit of 25, as
described above.

Unbounded retirement
~~~~~~~~~~~~~~~~~~~~

Retirement is not proved unbounded. The ``retire_unbounded`` task runs the
retirement check by k-induction at depth 28, so a tracker that passes the
limit of 26 in the last step of an induction trace was allocated inside that
trace. It keeps every hazard invariant and adds the ones below, which the
harness asserts only when ``BOUNDED`` and ``INVARIANTS`` are both set.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Invariant
   * - Owed answers
     - A memory read, done pulse, W data report, RACK or WACK that the
       harness owes belongs to a live tracker that waits for it, and a done
       pulse is owed only after its completion was taken. A free tracker has
       no fault event waiting and no completion or memory read queued.
   * - Open waits
     - A live tracker with its lookup busy flag set has a lookup in a stage or
       in the registered decision. A memory read, memory write, snoop or
       filter update that it has open is queued, owed or, for a snoop, in the
       snoop result register. A done pulse that it waits for is owed or its
       completion is queued, and its W data is owed until reported. A tracker
       that waits for RACK or WACK after its completion is over has had that
       completion taken.
   * - Ages
     - A live tracker has an age of at least 1. A request's age is at most the
       cycle count since reset and at least that count less 3 (one less than
       ``ALLOC_CYCLES``), and an eviction tracker's age is at most the cycle
       count. A request that has left its first lookup, by any decided step,
       an open lock, access, update or completion, or a released line, has an
       age of at least 6.

The task was run three times, and each run passed its base case to depth 28
with the invariants it had and failed its induction step on the bound. The
first failing trace began with live trackers of age 0, which the least age
now excludes. The second began with a tracker of age 1 that already had a
memory read open and a fault event waiting, which no run from reset reaches.
Its lookup was then decided at age 8 instead of 4, and a memory-update write
of the same line, allocated one cycle after it, waited behind it for 23
cycles and passed the limit. The lower bound of 6 removes that start. The
third run, with every invariant above, began with two young trackers that had
fault events waiting, which again no run from reset reaches, and a
predecessor of age 1 whose lookup was decided three times before it went on,
so that a tracker allocated behind it waited for 23 cycles. Closing the proof needs invariants that bound the time left to every tracker
by its age in each step of its flow, the replay after a victim clash and the
eviction it starts included, so that no predecessor starts an induction trace
later in its flow than a run from reset allows. These are not written. Each
run took 25 to 35 minutes at 3 trackers with Yices on the shared machine,
against about 4 minutes for the bounded ``retire`` task, so the task would
stay out of ``make prove`` even if it closed at this depth.

An earlier attempt at depth 10 with allocations in every cycle, at 3 trackers
and with the hazard invariants alone, also failed its induction step on the
age bound, with a tracker of age 12 waiting behind a predecessor of age 0.
``abc pdr`` on the hazard properties was still undecided after 15 minutes at
4 trackers (frame 11), before the invariants were written.
