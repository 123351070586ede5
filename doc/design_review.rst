Design review
=============

The plan was reviewed before any RTL was written by reviewers who had no part in
it and who worked concrete cases through it. A second review of the plan and the
requirements added the cases SR-1 to SR-6. After the first build the plan was
changed in five places (the banked line buffer with a free-running R engine, the
poisoned re-install of a failed eviction, memory-update writes and DVM Complete
passing a barrier with a capped DVM Complete timer pause, the W data timeout
with write cancel, and the QoS arbiter with an age limit), and a reviewer with
no part in the changes worked cases through them, which added DR-12 to DR-16
and recomputed the read throughput budget (about 0.45 beats per cycle on each
line buffer bank, 25 of 56 trackers and 13 of 32 slots per ACE-Lite port). Once
the banked line buffer, the new R engine and the QoS arbiter were built, a
reviewer with no part in them worked cases through their RTL, which added DR-17
to DR-19, and recomputed the budget from the RTL: about 0.45 response reads per
cycle on each bank (0.90 with dirty-data staging reads at the same rate), 27 of
56 normal trackers per slice for the ACE-Lite streams and 14 of 32 slots per
ACE-Lite port. Once barriers, DVM and exclusives were built, a reviewer with
no part in them worked cases through their RTL, which added DR-25 to DR-30.
When the plan was changed so that ports learn of written line buffer beats from
notices and barriers are taken on ACE-Lite ports as well, a reviewer with no
part in the change worked cases through it, which added DR-20 to DR-24. Each
finding below was shown with a
failing case, and the plan was changed before the affected unit was built. The
last column names the test or run that covers the finding, or says plainly that
none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Port 0 reads A then B with ARID 5 and port 1 reads B then A with ARID 7,
       with A and B in different slices. Each slice allocates a different pair
       first, each tracker holds its line until RACK, and each R waits behind a
       same-ID read held in the other slice.
     - deadlock
     - Release points by type, so only line-holding requests keep the line to
       RACK or WACK. An ACE port does not send a line-holding request to one
       slice while an earlier same-ID request on that channel is open in the
       other slice.
     - ``test_crossed_id`` at the top level and the ACE port's DR-1 stall test
   * - DR-2
     - Port 0 writes Y and then WriteBacks X with one AWID. Port 1's ReadShared X
       meets the pending WriteBack and waits for its WACK, which same-ID order
       holds behind the write of Y, which waits behind port 1's own read of Y.
     - deadlock
     - The tracker waits for the WriteBack's memory B, never its WACK, and a
       write-pending CR carries no line state.
     - ``test_same_id_write_back`` at the top level (the WriteUnique and the
       WriteBack on one AWID, the other master reading both lines on one
       ARID), ``test_write_back_snoop`` and ``test_fixed_write_id``
   * - DR-3
     - A WriteNoSnoop of 16 lines from an ACE-Lite port needs more room than the
       8-line write buffer, so AWREADY would never rise.
     - hang
     - ACE-Lite ports take W data line by line and send each full line as a
       piece. ACE ports keep whole-burst acceptance and answer non-snooping
       bursts over four lines with SLVERR. Local answers drain W.
     - ``test_no_snoop_burst`` at the top level (16-beat ReadNoSnoop and
       WriteNoSnoop across both slices) and the ports' split-write tests,
       including a 64-line ACE-Lite burst
   * - DR-4
     - WriteUnique A, a memory barrier and WriteUnique F from one port. The
       barrier completed at allocation while A still waited in its chain, so
       another master saw the new F and the stale A.
     - ordering violation
     - A barrier completes only when every earlier transaction of the port has
       its completion from the fabric (data in the line buffer, or memory B for
       a write), which is no earlier than the point at which it becomes
       observable. Later requests stay in the port until then.
     - ``test_barrier_flag``, ``test_barrier_held_memory`` and
       ``test_barrier_reserved_tracker`` at the top level and the ports'
       barrier tests
   * - DR-5
     - An exclusive ReadOnce lets a unique holder stay unique, so its silent
       store is lost when the exclusive WriteUnique passes.
     - data corruption
     - An exclusive ReadOnce snoops with ReadShared.
     - ``test_exclusive_read_once`` at the top level and the tracker's
       exclusive tests in ``test_trk_excl``
   * - DR-6
     - A quarantined owner's line read by another port before the walker
       reached the set returned stale memory with OKAY.
     - data corruption
     - From the quarantine cycle, every lookup and entry write treats an
       owner-unique entry naming the port as poisoned.
     - ``test_quarantined_dirty_read`` at the top level and the filter's
       quarantine mask test
   * - DR-7
     - A DVM Sync target that never sends its DVM Complete left the Sync open
       for ever.
     - hang
     - Quarantine completes every Sync the port owes, and a missing DVM
       Complete times out as a fault of the target.
     - ``test_dvm_timeout`` at the top level, ``test_sync_timeout`` and
       ``test_quarantine`` in the unit tests of the barrier and DVM unit
   * - DR-8
     - A bypassing WriteBack got a memory error and the waiting read returned
       old memory with OKAY.
     - data corruption
     - The bypassing write passes its error to the waiting tracker, which
       answers SLVERR and poisons the line.
     - ``test_bypass_write_error`` at the top level and ``test_trk_mut``
       (bypassing WriteBack with a memory error, in both orders)
   * - DR-9
     - A poisoned entry hit by a double-bit error was rebuilt clean by the
       degraded-set broadcast, so stale memory was returned with OKAY.
     - data corruption
     - The side array keeps a copy of every way's poison bit, and a rebuilt
       entry is poisoned when that copy was set.
     - ``test_lost_poisoned_way`` and ``test_filter_ecc`` at the top level,
       the tracker's degraded-rebuild tests with a lost poison copy in
       ``test_trk_flows``, and the filter's lost-poison test. The clearing
       writes are covered by ``test_degraded_poison_clear`` and by the
       tracker's degraded-clear tests in ``test_trk_flows``
   * - DR-10
     - A faulty master drops one CR and answers the next AC with data. With
       several snoops open, the data of line Y is taken as line X.
     - data corruption
     - One snoop open per ACE port.
     - ``test_dropped_cr`` at the top level with the fault-injecting ACE
       model, the snoop engine's error and timeout test, and an assertion of
       one AC per port in the ACE port
   * - DR-11
     - Pseudo-LRU and the degraded flag shared a word of a one-port macro with
       no write mask, so two lookups in one set overwrote each other's bits.
     - correctness
     - The side array is a 1R1W register file written with a bit mask.
     - the filter's masked side-array test (two updates to one set in consecutive cycles)
   * - SR-1
     - After a CleanUnique race or a clean-on-share, the line was released on
       RACK while the dirty data's memory write had no B yet. The next read of
       the line went to memory ahead of that write and returned stale data.
     - data corruption
     - A line-holding tracker releases its line on RACK or WACK and only once
       every memory write it issued has its B.
     - ``test_held_memory_write``, ``test_readonce_after_clean_share`` and
       ``test_clean_unique_race`` at the top level, and the message model
   * - SR-2
     - A victim way was chosen for one line while a ReadUnique of the victim
       line was already in the lookup pipeline, so its update was lost or
       overwrote the new line and two unique copies could exist.
     - data corruption
     - Before replacing a way, the victim's line is compared with every active
       tracker, including one being allocated. On a match another way is
       chosen or the lookup is replayed.
     - ``test_victim_race`` and ``test_victim_race_directed`` at the top level, the tracker's back-invalidation race test, and the pipeline model
   * - SR-3
     - Two ports each hold a WriteBack behind a synchronization barrier while the
       other port's read waits for that WriteBack's memory B.
     - deadlock
     - WriteBack, WriteClean, WriteEvict and Evict pass a pending barrier in the
       port.
     - ``test_barrier_write_back_cross`` at the top level and the ACE port's
       write barrier tests
   * - SR-4
     - The reserved trackers of memory-update writes could not be reached while
       an ordinary write of the same port waited ahead of the WriteBack for an
       unreserved tracker that never freed up.
     - deadlock
     - A memory-update write may enter a slice ahead of the same port's earlier
       writes to other lines. Same-ID B order is kept by the port.
     - ``test_reserved_trackers`` at the top level and the ACE port's memory-update bypass test
   * - SR-5
     - A master that sends a WriteBack AW and never its W data hangs every
       tracker that waits for that WriteBack's memory B.
     - hang
     - A W data timeout quarantines the port, and quarantine cancels the
       port's incomplete writes, which are reported failed to waiting trackers.
     - ``test_write_back_no_wdata`` at the top level and the ACE port's W data
       timeout test
   * - SR-6
     - A healthy port is quarantined for a late DVM Complete because its own
       reads wait on a dead port and hold every read slot.
     - containment
     - The DVM Complete timer of a target pauses while any of its requests
       waits for a snoop of another port, and DVM Complete takes one of three
       read slots kept for it and passes a pending barrier.
     - ``test_dvm_wait_pause`` and ``test_dvm_complete_barrier`` at the top
       level and ``test_timer_pause`` in the unit tests of the barrier and DVM
       unit
   * - DR-12
     - A port answers every snoop with CRRESP Error. Four misses into four full
       sets pick victims it owns, so all four eviction trackers fail, and each
       re-install of its victim needs a fifth eviction tracker.
     - deadlock
     - A re-install never needs another tracker. It takes a free way, or puts
       the poisoned victim into the chosen way and the failing tracker carries
       on as eviction tracker of that way's old line.
     - ``test_cr_error_eviction`` and ``test_eviction_write_error_sets`` at
       the top level (four sets, every victim's eviction failing by CRRESP
       Error or by a memory write error) and the tracker's failed-eviction
       tests in ``test_trk_flows`` (free way, hand-over and four failing at
       once)
   * - DR-13
     - A WriteLineUnique heads its chain and invalidates a dirty copy elsewhere,
       then its W data never comes and the write is cancelled, so the next read
       returns stale memory with OKAY.
     - data corruption
     - A write enters the fabric only when all its data is in the port's write
       buffer, so a cancel applies only to writes that never entered.
     - ``test_write_unique_no_wdata`` at the top level (WriteLineUnique and a
       partial WriteUnique whose W data never comes) and the ports' W data
       timeout tests
   * - DR-14
     - A DVM Sync target answers CR but its DVM logic hangs, while its cores
       always have a request waiting on another port, so its paused DVM
       Complete timer never runs out.
     - hang
     - The pause of the timer is capped at one snoop timeout per Sync.
     - ``test_dvm_pause_cap`` at the top level and ``test_timer_pause_cap`` in
       the unit tests of the barrier and DVM unit
   * - DR-15
     - A DVM Complete with the ARID of a read still waiting on memory got its
       R first, so the master paired it and its RACK with the wrong read.
     - data corruption
     - DVM Complete takes one of three read slots kept for it and keeps its
       place in the same-ID chain and RACK order.
     - ``test_dvm_complete_order`` at the top level and the ACE port's DVM
       Complete tests
   * - DR-16
     - WriteBacks that pass a barrier take all four reserved trackers and
       retire only on WACK behind a held same-ID B, while another write waits
       for a reserved tracker.
     - deadlock
     - Memory-update trackers retire at memory B and filter update, and the
       port tracks their B order and WACK in its slot table.
     - ``test_barrier_reserved_tracker`` at the top level, the ACE port's
       ``test_retire_at_b`` and the tracker's unit tests
   * - DR-17
     - An ACE-Lite port with R interleaving turned off holds its quota of
       trackers in slice 1 with two undelivered reads, then starts the beats of
       a ReadNoSnoop split over both slices. The burst locks the R channel
       while its second piece waits for a slice 1 tracker that only the two
       locked-out reads can free.
     - deadlock
     - With interleaving off, a split burst may start before its last piece
       is accepted only when no other read of the port that was sent still
       has beats to send, so a locked burst never waits for trackers held by
       reads it locks out.
     - the R engine's ``test_interleave_off_split_quota`` (the case above) and
       ``test_interleave_off_quota_random`` (200 reads, quota 2), and
       ``test_interleave_off_quota`` at the top level (split and single-line
       reads from two ports with interleaving off and QUOTA 2, which cannot
       force the exact order of the case)
   * - DR-18
     - A port at its quota has an AR and an AW waiting while another port is
       granted every cycle. At each quota opening the round-robin pointer wraps
       to the lowest source, so the port's AR wins every opening and its AW is
       never granted.
     - hang
     - Aged requests are granted oldest first by an arrival-order matrix, so
       an aged request is granted by the 16th cycle in which it competes,
       whether it competes every cycle or only at openings.
     - the arbiter's ``opening_wait_bound`` test (quota and tracker-class
       openings, QOS_AGE 0 and 16), the assertion ``a_aged_wait_bound``, and
       ``test_quota_change`` at the top level, which checks only that the
       reads and writes of every port finish at QUOTA 1
   * - DR-19
     - QUOTA is lowered while a port holds trackers. In the first cycle of the
       new value the registered quota check still uses the old one, so one more
       tracker is granted than the new quota allows.
     - minor
     - The tracker registers QUOTA, computes its checks from the registered
       value and holds every port's grant in the cycle in which the checks
       still reflect the old value.
     - ``test_quota_change`` at the top level lowers and raises QUOTA under
       traffic and finds no request taken after a write above the new value;
       the one-cycle overshoot itself cannot be seen at the ports
   * - DR-20
     - Port 0's ReadShared hits port 1's dirty copy. CD beats are written and
       their notices, if they named only the tracker, reach port 0 before the
       completion that tells the slot its tracker, so no slot takes them and
       the read waits forever with the line held until RACK.
     - hang
     - A notice names the port, slot and beat, looked up from the tracker that
       owns the line buffer entry, and a slot collects notices from its
       allocation on. A tracker stops sending notices once the port has taken
       the read's last beat, and the port frees no slot before that.
     - ``DirtyHitNoticeTest`` (ReadShared and ReadUnique dirty hits in both
       slices, all four notices before the completion),
       ``tb_port_rd.test_notice_order`` and the assertion ``a_note_open``
   * - DR-21
     - A DMA's ReadNoSnoop of 16 beats over four lines is one slot with four
       trackers in two slices. Notices of pieces 1 to 3 arrive while piece 0 is
       still returning and match no tracker of the slot, or overwrite it.
     - hang, wrong data
     - Already so in the design: each line piece has its own read slot and one
       tracker, chained behind the previous piece as a same-ID successor.
     - ``SplitBothSlicesTest`` (eight bursts over four and five lines on the
       four ACE-Lite ports, notices of both slices in the same cycle) and
       ``tb_port_rd.test_read_split``
   * - DR-22
     - An ACE-Lite master sends a ReadNoSnoop with ARBAR = 01 and ARLEN = 3 and
       no AW half. Counted as an AR half, it pairs with the next real AW half,
       that pair fails, and every later barrier of the port pairs out of step.
       A half left alone through a quarantine does the same after the release.
     - lost containment, hang of the port
     - Halves pair only when their IDs and AxBAR[1] match. A failed half still
       takes part, a half alone past ACK_TIMEOUT or paired with a different
       half is answered DECERR and logs BAR_PROTOCOL, and quarantine empties
       the pairing queues.
     - ``BarrierPairingTest`` (a malformed half, halves of different IDs and a
       lone AR half on an ACE port and an ACE-Lite port, each followed by good
       pairs completing in order), ``BarrierQuarantineTest`` (a lone half
       through a quarantine and release), ``BarrierBasicTest``
   * - DR-23
     - An ACE-Lite port takes WriteUnique A, both halves of a memory barrier and
       WriteUnique F while A's W beats still arrive. A has no tracker, so no
       slice reports it, the barrier completes and F is written first.
     - ordering violation
     - The port judges a barrier over every request it took before the half,
       writes still collecting data and unsent pieces of split bursts included.
       The built port already did so on ACE ports, and ACE-Lite ports now take
       barriers with the same logic.
     - ``BarrierCollectingWriteTest`` (ACE and ACE-Lite port),
       ``LiteBarrierTest`` (split write behind both barrier kinds),
       ``tb_lite_port.test_barrier``
   * - DR-24
     - An ACE-Lite ReadNoSnoop misses and a synchronization barrier follows. The
       read's completion reaches the port before its last beat is returned, and
       the barrier is answered first.
     - ordering violation
     - A read counts as complete for a barrier only when its last beat has been
       returned.
     - ``BarrierAfterMissTest`` (R held 200 cycles on ACE port 0 in both
       slices), ``LiteReadBarrierTest`` for an ACE-Lite port, and the port
       model's check of the read side's barrier readiness in the ACE port's
       barrier tests
   * - DR-25
     - A port fills its four monitors in one slice, another port's write
       clears the first, the next exclusive read takes the freed monitor, and a
       further read replaces that newest monitor instead of the oldest.
     - wrong response
     - Each monitor keeps its age in its port, every set and reuse makes it
       the newest, and a full port replaces the one set longest ago.
     - ``tb_excl`` ``replace_oldest_after_refill``, the reference model's
       ``test_monitor_refilled_after_clear_is_newest`` and
       ``test_monitor_refill`` at the top level
   * - DR-26
     - A port takes a barrier AR half, is disabled, and answers the AW half
       locally. The AR half never completes, and after the port is enabled
       again the next AW half pairs with it, so later writes pass earlier reads.
     - hang, ordering violation
     - A disabled port still carries barrier halves. A half with an illegal
       encoding is answered locally and still takes part in pairing (DR-22).
     - the ACE port's ``test_port_disabled`` and ``test_disabled_barrier`` at
       the top level
   * - DR-27
     - A failing exclusive CleanUnique left the line's monitors set, while the
       interface specification said that any CleanUnique clears them.
     - specification
     - The specification now leaves the monitors as they are for a failing
       exclusive CleanUnique, which grants nothing.
     - the tracker's exclusive CleanUnique tests in ``test_trk_excl``, the
       assertion ``a_excl_fail_quiet`` and ``test_failed_exclusive_upgrade``
       at the top level
   * - DR-28
     - An exclusive WriteUnique that misses in a degraded set is held for its
       victim check with EXOKAY and clears its own monitor. The check replays,
       the repeated decision fails the write, and the kept EXOKAY is returned
       for a write that was not performed.
     - data corruption
     - The held decision is the serialization point. Its verdict is kept for
       the replayed decision, and a replay clears the EXOKAY flag.
     - the tracker's ``held_write_replayed`` test
   * - DR-29
     - An Evict taken behind a normal write that a barrier holds waits for the
       barrier, although the specification let every Evict pass it.
     - minor
     - The specification now says that an Evict passes a pending barrier only
       when no held write is ahead of it. Nothing waits on an Evict, so no
       deadlock follows.
     - none, the specification was changed to match the design
   * - DR-30
     - A disabled ACE port receives a DVM Sync and its master sends the DVM
       Complete, which the port answers locally without counting it. The
       originator's Sync waits for DVM_TIMEOUT and the healthy port is logged,
       or the Sync never completes when the timeout is off.
     - lost containment, hang
     - A disabled port carries DVM Complete.
     - the ACE port's ``test_port_disabled`` and ``test_disabled_dvm`` at the
       top level

Review of the tracker picks, quarantine timing, late snoops and lost poison
---------------------------------------------------------------------------

This release changed the plan in four places: the tracker's registered
free-tracker picks with enables copied for each group of eight entries, the
snoop engine's line buffer write pick that sees a quarantine one cycle late
together with the registered line buffer notices at the ports, the end of a
timed-out snoop at the ACE port whatever POLICY holds, and the rule for a set
whose lost way held poison together with the degraded sets kept through a
clear walk. A reviewer with no part in the changes worked cases through them,
which added DR-31 to DR-34.

No fault was found in the quarantine timing or in the late snoops. The cases
were a quarantine in the cycle a CD beat is first offered to the line buffer,
with and without the line buffer ready, a quarantine while another port's beat
is held, a notice in the allocation cycle of its slot and in the cycle before,
and a same-ID read allocated in the cycle of its predecessor's last beat. For
the late snoops they were a CR taken one cycle before the engine's timeout, in
that cycle and in the cycle after it, each with and without DataTransfer and
with CD beats ahead of the CR, an AC that the master takes in the cycle of the
timeout notice or later, a timeout that only logs followed by a quarantine and a
RELEASE while the answer is owed, and a quarantine starting in the cycle of the
timeout. With the registered notices ``test_latency`` measured a miss at 15
cycles + L and a dirty hit at 22 cycles + d on every port and slice, as before
the change, because a miss's first notice reaches the port one cycle ahead of
its completion. In the tracker picks the cases were an allocation and a retirement in
one cycle, back-to-back allocations, an eviction and an allocation in one cycle
with one and with two trackers free, no tracker free, and reset, and none
failed. DR-34 is about the structure of the picks only.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-31
     - Way 3 of set 5 in slice 0 held a poisoned entry and takes an
       uncorrectable error. A DMA on an ACE-Lite port writes a 4 MiB buffer
       with full-line WriteNoSnoop and reads it back with ReadNoSnoop. Sixteen
       of its lines fall in that set, where at most 15 ways can hold them, so
       at least one clean entry is a victim before the read-back, and that read
       is answered SLVERR although memory holds the data just written. The
       broken way is never free and never a victim because its poison copy is
       set, so the set keeps this rule and its degraded flag until reset, and
       no DEGRADED_CLEAR ends it. The specification says that a full-line write
       clears such a false error.
     - false errors until reset
     - Not fixed in the design. The specification now says that the rule lasts
       until reset, that at most 15 lines of the set can be cleared at one
       time, and why no clear walk can end it: the fabric does not know which
       line was poisoned. Naming the lost line instead needs a separately
       protected copy of the tag of every poisoned entry.
     - ``tb_trk_flows.degraded_lost_no_snoop`` (a full-line WriteNoSnoop over a
       victim in such a set) and ``tb_sf.test_lost_poison_and_degraded_clear``
       (the broken poisoned way is never free). No test measures the false
       errors of a 16-line buffer, which are a known issue.
   * - DR-32
     - Set 5 holds line Y owner-unique for port 1 in way 7 and a poisoned line
       in way 3. Both words take uncorrectable errors, so Y has no entry and the
       lost way held poison. An ACE-Lite port sends a full-line WriteNoSnoop to
       Y, which misses, snoops nothing and leaves a clean entry with no holder.
       Port 0's ReadUnique of Y then hits that entry, snoops nobody and is
       given the line unique while port 1 still holds it dirty.
     - data corruption (single writer)
     - A full-line WriteNoSnoop that misses in such a set is rebuilt like a
       WriteLineUnique: it broadcasts MakeInvalid to every ACE port other than
       the requester, in a free way or over a victim, and leaves its clean
       entry after the memory write. With every way poisoned it writes memory
       without a snoop or an entry. No other write leaves an entry in a
       degraded set without a broadcast: a partial WriteNoSnoop and a WriteBack
       or WriteClean that misses leave none, and the other writes rebuild.
     - ``tb_trk_flows.lost_no_snoop_holder`` (a dirty holder whose entry was
       lost, in a free way and over a victim, then a ReadUnique from another
       port), ``degraded_lost_no_snoop`` and ``LostPoisonedSetTest``
   * - DR-33
     - You flush and write DEGRADED_CLEAR. During the walk you flush again,
       port 1 caches line L of set 900, and a lookup finds the word of L broken
       in set 900 ahead of the walk, which is noted for the running walk. A
       second lookup finds set 100 broken behind the walk, which is noted for
       the next walk. You then write DEGRADED_CLEAR again, which restarts the
       running walk over every set. The rule does not say which note the
       restarted walk keeps. If it takes the note of the next walk, and the
       broken way of set 900 is written again before the walk arrives, the
       flag of set 900 is cleared while port 1 holds L with no entry, and a
       ReadUnique of L from port 0 misses without a broadcast.
     - specification, data corruption if built so
     - A running clear walk holds two noted sets. A DEGRADED_CLEAR during the
       walk merges the sets still held, the set noted for the next walk and a
       set found in that cycle into the new walk's two notes, and a third
       distinct set spoils the new walk. A spoiled walk stays spoiled when it
       starts again. The specification says so under Quarantine.
     - ``tb_sf.test_clear_restart`` (the DR-33 case, then a third set found
       ahead of the restarted walk), checked against the testbench's model
       of the notes in every test of ``tb_sf``
   * - DR-34
     - The design says that the picks are made with and without the eviction
       and that the eviction only selects one. In the RTL the eviction selects
       inside each group of eight, ahead of the choice of the group, and the
       retirement grant, which the victim decision's hand-over gates, enters
       ahead of both levels. The latest decision of the tracker therefore runs
       through the whole two-level pick and its index encoder into the pick
       registers. The tracker's timing table was measured before this change.
     - minor, timing not measured
     - The design now describes the path as built. The whole design was timed
       with it, and no tracker path has less than 272 ps of slack before
       placement.
     - ``make synth-hier``
