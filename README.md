# Zander-CI

Zander-CI is an AMBA ACE coherent interconnect in SystemVerilog for an eight-port
SoC fabric. It joins four ACE cluster ports and four ACE-Lite I/O ports to two
128-bit AXI4 memory ports through two points of coherency (slices). Each slice
has 64 trackers, a 32,768-entry inclusive snoop filter in ASAP7 SRAM macros, a
line buffer and its own memory port. The block runs on one clock, targeted at
450 MHz in ASAP7.

```
 ACE 0..3 ----+                         +-- slice 0: tracker + CAM, snoop filter, line buffer -- memory 0 (AXI4)
 ACE-Lite 4..7+-- arbiter and router ---+
              |                         +-- slice 1: tracker + CAM, snoop filter, line buffer -- memory 1 (AXI4)
              +<-- response return <---- line buffers, completions
 snoop engine: AC/CR/CD of the ACE ports <--> trackers of both slices, barrier and DVM unit
 exclusive monitors: one table per slice, in the tracker
 registers: APB, timeouts, enables, quota, syndrome log, interrupt
```

The specification is in `doc/interface.rst` (ports, transactions, ordering,
errors, registers, reset), the design in `doc/microarchitecture.rst`, the test
plan in `doc/test_plan.rst` and the design review in `doc/design_review.rst`.
Software sees the registers through `sw/zci_regs.h`.

## Features in this release

- Every coherent read from the ACE ports (ReadClean, ReadNotSharedDirty,
  ReadShared, ReadUnique) with snoops to the filter's holders, data from CD or
  memory, clean-on-share memory writes and PassDirty passed on for ReadUnique.
- CleanUnique and MakeUnique from the ACE ports, including the CleanUnique race
  whose loser completes and reissues ReadUnique, and MakeUnique dropping dirty
  copies elsewhere.
- CleanShared, CleanInvalid, MakeInvalid, WriteUnique and WriteLineUnique from
  ACE and ACE-Lite ports, with a partial WriteUnique merged over snooped dirty
  data in the line buffer.
- WriteBack, WriteClean, WriteEvict and Evict from the ACE ports, on four
  reserved trackers per slice, with the write-pending snoop race handled by the
  WriteBack bypass.
- ReadNoSnoop, ReadOnce and WriteNoSnoop from every port, with non-snooping
  bursts split into line pieces across both slices.
- Same-line serialization in each slice through a CAM chain, line release
  points by type, and the cross-slice same-ID stall of the ACE ports.
- Back-invalidation with pseudo-LRU victims that skip locked and poisoned ways,
  and a failed eviction re-installed as a poisoned entry without another
  tracker.
- Filter SECDED with correction and scrub, degraded sets rebuilt by broadcast
  snoops, ECC counters and interrupt, and DEGRADED_CLEAR.
- In a degraded set whose lost way held poison, every read of a line without
  an entry is answered SLVERR, and every full-line write, snooping or not,
  clears the line after a broadcast that removes any cached copy.
- Port checkers that answer illegal encodings, types not allowed on the port and
  malformed bursts locally with DECERR or SLVERR and the right beat count.
- Input registers for AR and AW on every port, ACE and ACE-Lite, so no port
  decision starts from the AR or AW inputs.
- Write buffers of 16 lines in register files. An ACE port reserves buffer lines
  by each write's own length, keeping one line for memory-update writes, so
  WriteBacks stream back to back.
- Timeouts on every wait on an outside master (CR and CD, RACK, WACK, R and B
  acceptance, W data), each logging a syndrome and quarantining the port by
  POLICY. A quarantined port answers locally, drops its responses, cancels its
  incomplete writes, is never snooped, and has its owner-unique lines poisoned
  from the first cycle, made permanent by the filter walker. Software can
  quarantine and release a port.
- A port R engine that picks any ready slot each cycle, interleaves IDs across
  both slices (per port, by register) and returns a memory error on the beat
  it hit; a line buffer banked by beat parity. Ports learn which beats are
  present from short notices (port, slot, beat) that the slices send for every
  line buffer write of read data, never from the line buffers' valid vectors.
- QoS arbitration per slice: AxQOS class, weighted round robin with per-port
  weights and an age limit.
- Memory and synchronization barriers on every port, ACE and ACE-Lite,
  completed across both slices, with WriteBack, WriteClean, WriteEvict, Evict
  and DVM Complete passing a pending barrier. Halves pair by ID and barrier
  type, a failed, lone or mismatched half is answered DECERR and logged as
  BAR_PROTOCOL, and a read counts for a barrier only once its last R beat is
  taken.
- DVM messages, two-part messages included, forwarded to the other ACE ports,
  and DVM Sync with per-target DVM Complete bookkeeping, three read slots kept
  for DVM Complete on each ACE port, and a DVM Complete timeout that pauses
  while the target waits on another port, capped at one snoop timeout, and
  while an AR waits at the head of the target's AR input register.
- Exclusive accesses: CleanUnique exclusives for the ACE ports, and AXI
  exclusives (ReadNoSnoop and WriteNoSnoop, ReadOnce and WriteUnique) from every
  port with four monitors per port in each slice.
- Memory-update trackers that retire at memory B, with the port keeping their B
  and WACK order.
- A RACK or WACK that arrives after its timeout retired the transaction is
  absorbed and logged as LATE_ACK, and an offered AC stays valid through a
  quarantine until its handshake.
- An R beat or B that the port is offering when a quarantine or an acceptance
  timeout starts the drop stays valid with its payload until the master takes
  it, while the trackers and slots behind it retire.
- A CR or CD line that arrives after the port ended its snoop, at a
  quarantine or at a snoop timeout whether or not POLICY quarantines the port,
  is absorbed and logged as LATE_SNOOP, and in quarantine owed answers lapse
  after a snoop timeout of silence, so a reset master never leaves its port out
  of step after the release.
- A snoop of a line waits between the R of a read that the port answered itself
  and its RACK, as for a read that the fabric serves.
- APB registers with one wait state: version, status, port enables, quota,
  timeouts, QoS weights and age, interleave control, interrupts, quarantine and
  release, the 16-entry syndrome log, per-port fault counters and ECC counters.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with
the packages pinned in `dv/requirements.txt`, and rumur for the protocol models.

| Command | What it does |
|---|---|
| `make lint elab model prove coverage mutants` | the checks that CI runs. `.ci/run` installs the packages, starts `make lint`, `make elab` and `make prove` one after another in the background, runs `make model` and then `make coverage`, prints the background logs with their results, and then runs the mutants of every unit whose tests passed |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys elaboration with checks for latches, loops and driver faults |
| `make test` | every unit and top-level test under `dv/` with pytest on `TEST_JOBS` workers (default `nproc`), each model built once. The first test of each model starts first, the top level ahead of the units, and each worker queues one test at a time. When `dv/test_durations.txt` is present, the tests of each group start longest first. It is written by `dv/common/test_durations.py` from the JUnit file of a full `make coverage` run |
| `make coverage` | every test of `make test` once more with Verilator line and branch coverage, then the coverage of each unit and the functional bins of the top-level tests (`dv/common/coverage_report.py`) |
| `make model` | the rumur models in `dv/murphi/` |
| `make prove` | the SymbiYosys checks of the tracker in `dv/formal/` (`PROVE_TASKS` picks the tasks, by default `hazard hazard_unbounded retire cover`, with `retire_unbounded` left out), 477 s in a `.ci/run` of this release, where it ran beside the tests (its own `prove: finished in` line) |
| `make mutants` | the mutant table in `dv/mutants/`, each mutant against the test its row names, `MUTANT_JOBS` at a time. A run stops at the first failing test, which kills the mutant. The first row of each unit folder runs ahead of the others, which then compile most of their model from its ccache entries |
| `make synth` | OpenROAD-flow synthesis and timing at the slow corner, outside CI |
| `make synth-hier` | every unit synthesized alone, then `zci_top` around them, timed together, outside CI |
| `make budgets` | the port budgets of the units in `syn/layout/budgets.tcl`, from the netlists of a `make synth-hier` run (`BUDGET_SYN_DIR`, by default its `SYN_DIR`), then every unit timed alone with them, outside CI |
| `make pnr` | every unit of `PNR_UNITS` (by default all eleven) placed and routed on its own by the OpenROAD flow at the WC and BC corners through GDS, `PNR_JOBS` units at a time on `PNR_CORES` threads each, then the verdict of each unit. It fails if any unit fails, outside CI |
| `make pnr SYN_DESIGN=<unit>` | one unit laid out, then its layout figures (`syn/layout_report.py`), outside CI |
| `make pnr-retime SYN_DESIGN=<unit>` | a finished layout of `make pnr` timed again at both corners on its extracted parasitics under the current SDC, then its figures, outside CI |
| `make gate-x` | every unit netlist of a `make synth-hier` run (`GATE_SYN_DIR`, by default its `SYN_DIR`) taken from X through reset in Icarus with the PDK's cell models, checking every valid, ready, interrupt and APB response output, outside CI |
| `make gate-top` | the top-level test `GATE_TEST` (default `RandomTest`) once for each unit of `GATE_UNITS`, with that unit's netlists in place of its RTL, outside CI |
| `make gate` | both of the above |

`make lint TOP=<unit>` and `make elab TOP=<unit>` check one unit alone. Build
output goes to `build/` (set `ZCI_BUILD` to move it).

## Measured results

All figures below were measured on this release. The make target named in
each row is the one that measured it.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Miss latency, idle fabric (`test_latency`) | 18 cycles + L | 15 cycles + L, one cycle of it in the ACE AR input register | `test` |
| Dirty-hit latency, idle fabric (`test_latency`) | 22 cycles + d | 22 cycles + d, one cycle of it in the ACE AR input register | `test` |
| Memory R channel busy, ACE-Lite read streams, L = 100, 20,000 cycles (`test_throughput`) | 90% on each port | 99.2% and 94.8% | `test` |
| Containment, faults logged with the right syndrome, one faulty ACE port (`test_containment_ace`) | 95% | 50 of 50 (100%), no data mismatch or hang on the other seven ports | `test` |
| Containment, faults logged with the right syndrome, one faulty ACE-Lite port (`test_containment_lite`) | 95% | 55 of 55 (100%), no data mismatch or hang on the other seven ports | `test` |
| Wait of a low-QoS request under high-QoS saturation (`test_qos`) | at most QOS_AGE + 15 cycles at the arbiter | 64 cycles over the idle latency with QOS_AGE = 64, and shares of 0.143, 0.286 and 0.572 for weights 1, 2 and 4 | `test` |
| Lint of the simulation and synthesis builds | no warning | no warning | `lint` |
| Yosys elaboration checks | no finding | no finding | `elab` |
| Mutants (deliberate one-line test bugs in copies of the RTL) | 30 drawn, at most 2 waived | 67 rows, at least three on every unit, none waived. A `.ci/run` of this release on a clean clone with an empty HOME ran every row at its line in the repaired RTL: 64 killed and M07, M20 and M23 proved equivalent with eqy. The rows M04 and M10 of `zci_snp.sv` and the waived M19 of `zci_snp_chan.sv` left the table, because the restructured table update and the registered line buffer write removed their lines. Rows whose lines moved follow their old text, and M66 inverts the condition that spoils a restarted clear walk | `mutants` |
| Tracker hazard properties (one owner per line, link behind the youngest, release at the head, no victim of a tracked line or locked way) | proved | proved unbounded by k-induction to depth 8 at 4 trackers and 2 lines, with the chain, lookup, registered-decision and filter-model invariants proved in the same run, but without write-pending answers and cancelled writes. Bounded to depth 14 at 8 trackers and 4 lines with every answer. See the known issues | `prove` |
| Tracker retirement with every outside answer in the cycle it is owed, 3 trackers, 2 lines | every tracker retires within a stated bound, proved | bounded to depth 32: every tracker allocated in the first 4 cycles is granted retirement within 26 cycles, the longest flow at this size; not proved unbounded, because the k-induction task `retire_unbounded` (depth 28) passes its base case and fails its induction step, so it is not in the default task list. See the known issues | `prove` |
| Line and branch coverage of every unit | 90% of each | 14 of 14 units, every one at 98.6% of lines and 98.5% of branches or more (`zci_snp` 100.0% and 100.0%, `zci_sf` 100.0% and 98.7%, with the SECDED bit position functions, which run only at elaboration, left out of the count); `zci_top`, `zci_lite_port`, `zci_port_core`, `zci_trk_cam_line` and the two SECDED modules hold no line or branch point. Measured by a `.ci/run` of this release on a clean clone with an empty HOME, in 2,092 s on eight workers with `make lint`, `make elab` and `make prove` beside it: 255 tests, 254 passed and the one expected failure of the known issues failed. `make coverage` fails when a unit is below 90% of lines or branches or a bin is never hit, and takes the bins from passing runs only. The test plan, section Coverage, gives the reason for every point left uncovered | `coverage` |
| Functional bins of the top-level tests | every bin hit | 143 of 143 request bins, 13 of 13 CRRESP combinations, 28 of 28 syndrome codes and 5 of 5 corner cases, from the 153 passing top-level runs of the same `.ci/run`, with the request bins following quarantine and PORT_ENABLE. One sample fell outside the bins, the stale WriteBack that `test_snoop_timeout_dirty_line` sends after its snoop timed out, which meets a miss (test plan, section Coverage) | `coverage` |
| Synthesized netlist from X through reset in Icarus, every control output known | every unit | all 11 units pass, every variant, on the netlists of the previous release; of the repaired RTL only `zci_snp` was run, on the synthesis netlist of its layout, and passes; see Gate-level checks | `gate-x` |
| Top-level test (`RandomTest`) with a unit's netlist in place of its RTL | every unit | `zci_resp`, `zci_regs`, `zci_sf` (both slices), `zci_arb`, `zci_bar_dvm`, `zci_mem_if` and `zci_snp` pass, 1,111 model checks each with no error, on the netlists of the previous release, and `zci_snp` passes again on the synthesis netlist of its layout on the repaired RTL; the other units were not run on the repaired RTL, and the ports, the tracker and `zci_lbuf` not run; see Gate-level checks | `gate-top` |
| Whole-design timing, worst setup slack at the slow corner before placement | no negative slack at 2,222 ps | +167.8 ps, no negative endpoint, on the RTL and SDC of c31f9c6, before the repairs of this release and the wire share, drive and load of its SDC; see Synthesis and layout | `synth-hier` |
| W channel busy, one ACE port streaming WriteBacks of distinct lines to both slices, L = 100 and the memory B with no added delay after the last W beat, 2,000 cycles (`test_write_back_stream`) | 90% | 100.0% (2,000 of 2,000 cycles), memory contents checked | `test` |

L is the memory latency measured at the memory port (AR handshake to the first R
beat) and d is the snooped master's delay (AC handshake to the later of its CR
handshake and first CD beat), as defined in the interface specification.

The mutant table with old text, new text, the catching test and the result of
every row is `dv/mutants/mutants.tsv`.

## Synthesis and layout

`make synth-hier` synthesizes the top level with its units as black boxes,
then every unit once for each set of parameters that its instances take in
`zci_top` (each ACE and ACE-Lite port for its own PORT, each tracker and filter
slice for its own SLICE), joins the netlists without parameter overrides and
times the whole design at the slow corner before placement, data pins only,
with the unit SDC applied at the top level's ports. Run it as
`make -j3 synth-hier` with `FLOW_HOME` set. The flow's own make is called one
job at a time for each design, and the units run side by side. On eight shared
cores the run takes 50 to 75 minutes, about 30 of them in the timing of the
joined netlist.

The figures below were measured by `make synth-hier` under the SDC of this
release. The run read the RTL while the changes of this release were being
merged, so the tracker slices, the four ACE ports, ACE-Lite ports 4 and 5 and
the line buffers were synthesized from their RTL before those changes, and
every other unit from its final RTL. The whole design was not synthesized
again on the final RTL, and `make synth` was not run again. The run took 150
minutes on eight cores shared with nine layout runs. The first column is the
run of commit c31f9c6 under the SDC of that commit, without the wire share,
port drive and port load.

| Figure | c31f9c6 | This release |
|---|---|---|
| Standard cells | 1,388,656 | 1,399,500 |
| Flops | 150,277 | 149,437 |
| Macros | 32 fakeram7_2048x39, 40 fakeregfile_128x64, 16 fakeregfile_64x64 | the same |
| Area (um2) | 296,937.6 | 298,014.6 |
| Worst setup slack | +167.8 ps | +165.6 ps |
| Total negative setup slack | 0 | 0 |
| Endpoints with negative slack, of the 20,000 worst | 0 | 0 |

| Unit (instance) | Cells | Flops | Macros | Area (um2) |
|---|---|---|---|---|
| `g_ace[0..3].u_port` (each) | 79,116 to 80,331 | 10,729 to 10,732 | 2 fakeregfile_64x64 | 10,823.2 to 10,924.3 |
| `g_lite[0..3].u_port` (each) | 68,461 to 69,912 | 10,073 and 10,104 | 2 fakeregfile_64x64 | 9,565.3 to 9,624.3 |
| `g_slice[0..1].u_trk` (each) | 271,385 and 271,550 | 20,949 | none | 32,531.5 and 32,564.7 |
| `g_slice[0..1].u_sf` (each) | 12,320 and 12,325 | 1,175 | 16 fakeram7_2048x39, 16 fakeregfile_128x64 | 60,338.4 and 60,341.9 |
| `g_slice[0..1].u_lbuf` (each) | 55,282 | 4,379 | 4 fakeregfile_128x64 | 7,401.2 |
| `g_slice[0..1].u_mem` (each) | 9,590 | 1,956 | none | 1,385.6 |
| `u_arb` | 30,922 | 2,280 | none | 3,588.2 |
| `u_snp` | 29,602 | 3,669 | none | 3,776.1 |
| `u_regs` | 31,647 | 2,213 | none | 3,830.2 |
| `u_resp` | 8,066 | 148 | none | 738.7 |
| `u_bar_dvm` | 6,012 | 935 | none | 856.0 |

The ten worst path groups are listed below, each a start and an end register
or port with bit and entry indices dropped. A start in `(top)` is an input
port of `zci_top`, timed with 40% of the period and half the wire share
outside and driven by a BUFx2.

| Slack (ps) | Endpoints | From | To |
|---|---|---|---|
| +165.6 | 944 | `i_apb_paddr` (top) | `u_regs/u_log.log_r` |
| +196.6 | 4 | `i_lite_wvalid` (top) | `g_lite.u_port/u_core.u_wr.u_aw.o_awready` |
| +215.7 | 21 | `i_ace_wvalid` (top) | `g_ace.u_port/u_core.u_wr.u_wdata.o_fits_used` |
| +216.3 | 4 | `i_ace_wvalid` (top) | `g_ace.u_port/u_core.u_wr.u_wdata.o_wready` |
| +218.6 | 21 | `i_ace_wvalid` (top) | `g_ace.u_port/u_core.u_wr.u_wdata.o_fits_normal` |
| +241.5 | 26 | `i_ace_wvalid` (top) | `g_ace.u_port/u_core.u_wr.u_wdata.normal_r` |
| +242.0 | 4 | `g_ace.u_port/u_core.u_wr.u_resp.u_bq.data_r` | `o_ace_bvalid` (top) |
| +256.8 | 4 | `g_lite.u_port/u_core.u_wr.u_resp.u_bq.data_r` | `o_lite_bvalid` (top) |
| +268.8 | 4 | `i_ace_crvalid` (top) | `g_ace.u_port/u_snoop.silent_r` |
| +276.1 | 1 | `i_apb_paddr` (top) | `u_regs/o_irq` |

The worst path runs from PADDR into the syndrome log. The three cross-unit
paths that the report names are AWREADY from the AW input registers at
+643.2 ps, the tracker checks through the pick into the ports at +542.8 ps, and
the port beat request to the line buffer macro address at +1,255.7 ps. The
joined netlist has no wire between units, so this timing does not count the
wire share.

`make synth SYN_DESIGN=<unit>` synthesizes and times one unit alone at its
default parameters with the unit SDC, and `VERILOG_TOP_PARAMS` (for example
`"SLICE 1"`) overrides them. Its report lists the worst path groups from the
unit's ports and, separately, those between the unit's own registers, which the
port paths would otherwise hide. The microarchitecture document gives the
breakdown of one ACE port and of the tracker.

`make synth` of `zci_top` keeps every unit and tracker entry as a module of
its own. Copies of a tracker entry, filter, line buffer or memory interface
whose elaborated logic is the same are mapped once, and a copy whose
parameters change its logic keeps its own module, so the two filter slices,
which differ in SLICE, are mapped apart.

The RTL changes of this release for timing keep every port's behaviour cycle
for cycle, except the tracker's QUOTA, which now takes effect one cycle later
(microarchitecture document, section "Arbiter to tracker"). The table gives
each changed unit synthesized alone (`make synth SYN_DESIGN=<unit>`) before and after its
change, under the budgets that the changes were made against, before
`make budgets` was run again.

| Unit | Change | Before | After |
|---|---|---|---|
| `zci_arb` | the pick orders the sources from registered state and the request fields, and applies the tracker checks last | -143.7 ps, `i_port_next_ok` to `o_ar_ready`, 21,596 cells | +11.6 ps, 30,922 cells |
| `zci_ace_port`, PORT 3 | the request queues select the pop last (`zci_fifo`) | -7.5 ps, AWREADY of the arbiter into the AW queue, 79,878 cells | +11.9 ps, 77,730 cells |
| `zci_lite_port`, PORT 4 | the same | -113.2 ps, ARREADY of the arbiter into the 32-entry AR queue, 69,912 cells | +12.1 ps, 69,263 cells |
| `zci_sf`, SLICE 0 and 1 | the walker plans its read from registers, and the lookup selects the macro address last | -56.8 and -36.8 ps, `i_lkp_valid` into the way RAM address | +117.7 and +216.7 ps |
| `zci_lbuf` | each beat decodes its own strobe and error flag update, and each bank reads the keep strobes of its own beats | -49.4 ps, 55,282 cells | +75.5 ps, 34,776 cells |
| `zci_trk` | the port checks use the registered QUOTA | -69.7 and -75.8 ps from `i_quota` to `o_port_next_ok` at slices 0 and 1 | no path from `i_quota` to an output |

The arbiter was proved equal to the one before, cycle for cycle at every
output, by a SymbiYosys miter at full size (k-induction), and the FIFO and
the line buffer by Yosys equivalence checks. These proofs are not part of the
project.

Each unit is laid out on its own. A path between two units is split into
three parts that add up to the 2,222 ps period.
The net between the units is given a wire share of 150 ps, about 160 um of
signal wire with a BUFx4 repeater every 100 um at the slow corner, which is the
distance between the facing pins of neighbouring units in a die of about
0.6 mm2. The driving unit may use 40% of the period less 75 ps up to its output
port (813.8 ps), and the receiving unit 60% less 75 ps from its input port
(1,258.2 ps). Hold allows 2% of the period on either side and counts no delay
on the net. Every data input is driven by a BUFx2_ASAP7_75t_R, the size of the
net's last repeater, and every output is loaded with 9 fF, four gate inputs of
about 0.51 fF and 40 um of wire up to the net's first repeater. Both budgets
count from the clock at one register of the unit, and a port of `zci_top` is
timed as if the outside were a unit with the same rule. The 50 ps clock
uncertainty of a path between units is counted once, at the receiving
register, so the output budgets of a unit give it back for setup and for hold.
The ports of `zci_top` keep it. The wire share is an allowance. The assembled
layout of the units is not timed, so a net longer than its share is not found.

A path that runs from an input port straight to an output port of a unit
crosses three or more units, and 40/60 would leave it no time. The ports of
such paths are budgeted from `syn/layout/budgets.tcl`, which the unit SDC
applies after the 40/60 rule and which `make budgets` writes. It times every
unit netlist of a `make synth-hier` run alone at the slow corner, with the
input drive and output load of the unit SDC, for the delay from its registers
to each output, from each input to its registers and from each input to each
output (the worst bit of each bus), and composes these on the top level's
wiring like a static timing analysis of unit ports, with the 150 ps wire share
on every net between units. Every net between units that touches a
port-to-port path, at either end, is then split at
T = AT + S * AT / (AT + P - RT), where AT is the arrival time at the driving
pin, RT the required time there with the net's wire share taken off,
S = RT - AT the slack and P the period, so every unit on a chain gets a share
of the chain's slack in proportion to its own delay. The driving unit's output
gets an output delay of P - T less the 50 ps clock uncertainty,
because the uncertainty is counted once on the chain, and every receiving
unit's input gets an input delay of T + 150 ps. A chain whose slack is negative
is listed as a miss in the log of the target. A unit with several instances
takes the tightest value of them, and all other ports keep 40/60.
`BUDGET_SYN_DIR` names the synthesis run, and `BUDGET_OVERRIDES` takes
`unit=netlist` pairs that time every instance of a unit from a later netlist
of its own. The target ends by
timing every unit alone with the new SDC.

The budgets of this release come from the `make synth-hier` run above, with
the tracker, the arbiter, the filter, the line buffer and both port kinds
taken from netlists of their final RTL (`BUDGET_OVERRIDES`: tracker slice 0,
ACE port 3, ACE-Lite port 4, and the arbiter, filter slice 0 and line buffer
netlists of their layout runs), and `make budgets` then timed every unit alone
with them. No budgeted net lies on a chain whose slack does not cover its wire
shares (0 of 104), so no unit gets a negative budget. The tightest chains are
the arbiter's AW ready and the tracker's memory-update allocation flag, each
with +288.0 ps at the driving pin.

| Unit | Worst setup slack alone | Worst port-to-port slack alone |
|---|---|---|
| `zci_ace_port` (PORT 3) | +30.5 ps | no port-to-port path |
| `zci_lite_port` (PORT 4) | +30.6 ps | no port-to-port path |
| `zci_trk` (slice 0) | -479.9 ps, from `i_alloc_req` | no port-to-port path |
| `zci_sf` (slice 0) | +117.7 ps | no port-to-port path |
| `zci_lbuf` | +98.7 ps | +98.7 ps |
| `zci_mem_if` | +62.8 ps | +62.8 ps |
| `zci_arb` | +99.3 ps | +129.0 ps |
| `zci_snp` | +59.3 ps | +416.1 ps |
| `zci_resp` | +150.6 ps | +150.6 ps |
| `zci_regs` | +53.8 ps | no port-to-port path |
| `zci_bar_dvm` | +473.9 ps | +770.5 ps |

The tracker's miss is described under Known issues. The QUAR
output of `zci_regs` must be valid 184.1 ps after the clock and the units that
take it see it at 334.1 ps.

`make pnr` lays the design out unit by unit, each unit of `PNR_UNITS` on its
own from the same config and SDC, with the port budgets above. A unit of more
than 40,000 cells is laid out at a reduced size, which its file in
`syn/layout` sets for layouts only (`ZCI_LAYOUT`, passed by `make pnr`), so
`make synth` and `make synth-hier` still map it whole. A reduced unit keeps
every part and its port widths and budgets, and only its slot tables or its
tracker count are smaller.

| Unit | Laid out as | Cells after synthesis, laid out and whole | Floorplan |
|---|---|---|---|
| `zci_bar_dvm` | whole | 6,012 | default |
| `zci_resp` | whole | 8,066 | utilization 15%, sized for its 2,297 pins |
| `zci_mem_if` | whole | 9,590 | default |
| `zci_sf` | whole, slice 0 | 12,320 and 32 macros | fixed die, macros in rows (`zci_sf_macros.tcl`) |
| `zci_snp` | whole | 29,602 | default |
| `zci_arb` | whole | 30,922 | utilization 25%, sized for its 3,040 pins |
| `zci_regs` | whole | 31,647 | utilization 25%, placement density 0.40 |
| `zci_lbuf` | whole | 34,776 | utilization 25%, placement density 0.40 |
| `zci_lite_port` | port 4 with 6 read slots and 4 write slots, of 32 and 16 | 30,859 of 69,263 | default |
| `zci_ace_port` | port 3 with 4 read slots, 1 DVM Complete slot and 4 write slots, of 16, 3 and 16 | 38,362 of 77,730 | default |
| `zci_trk` | slice 0 with 9 trackers, of 64 | 68,833 of 271,035 | default |

Both port kinds keep their sixteen write buffer lines and their register-file
macros. The tracker has a fixed part of about 35,600 cells (the CAM's 64 write
records, the 32 exclusive monitors and the fault and event counters) and about
3,690 cells a tracker, so 9 trackers, the smallest count that keeps both
reserves at four and both levels of the free pick, still come to 68,833 cells.
A reduced size shortens the paths that fan out over its arrays. The ACE-Lite
port's arbiter ready into its AR queue has +53.1 ps with 32 entries and
+132.4 ps with 6 in synthesis alone, and the tracker's allocation input, the
start of the full-size tracker's worst path alone, feeds 9 entries instead of
64.

The flow settings shared by every unit are in `syn/layout/common.mk`. Setup
is repaired 40 ps and hold 20 ps past zero, so that the detours of the
detailed routes do not bring either back below zero, and the resizer may add
buffers up to 60% of the instances, because every output must hold for 2% of
the period. No layout uses an ECO or a metal change, and the tree holds no such
script.

Each unit ends with `make pnr-report`, which prints the worst setup and hold
slack at the slow corner (WC) and at the fast corner (BC), all four on the
parasitics extracted from the routed layout. The report fails if any of the
four is negative, if one is missing or no path was timed, or if the detailed
router or the antenna check left a violation, and the flow itself stops on a
net that the detailed router leaves unrouted. Plain `make pnr` then prints the
verdict of every unit and fails if any unit failed. Set `PNR_JOBS` and
`PNR_CORES` for the memory at hand: detailed routing of `zci_snp` peaked at
10.7 GB on three threads and of `zci_arb` at 13.0 GB on two, so 24 GB holds at
most two such routes at once. `make pnr-retime SYN_DESIGN=<unit>` times a finished
layout again with its extracted parasitics under the current SDC and judges it
the same way.

The table gives the layouts of this release, each from `make pnr
SYN_DESIGN=<unit>` on two or three threads of a machine shared with other
layouts, synthesis and test runs. Cells are the standard cells of the routed
layout without taps and fillers, and DRC is the count of the detailed router.
Only `zci_resp` and `zci_bar_dvm` finished. `zci_resp` was laid out under the
final SDC and budgets. `zci_bar_dvm` was laid out under the budgets before
they were written again, and `make pnr-retime` judged it under the final ones
with the same figures. Every other layout was stopped before the end of
detailed routing, most of them because the machine ran out of memory with
several detailed routes at once (a detailed route of `zci_snp` peaked at
10.7 GB, one of `zci_arb` at 13.0 GB). For those the table gives the worst setup
slack at WC after global route with estimated parasitics, as the flow reported
it under the budgets of its own run, which for every unit but `zci_regs` were
the budgets before they were written again. No layout of the earlier releases
is valid under this SDC, and their rows are removed.

| Unit | Cells | Die area (um2) | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Antenna | State | Target |
|---|---|---|---|---|---|---|---|---|---|---|
| `zci_resp` | 9,312 | 5,209 | +83.6 ps | +231.4 ps | +35.5 ps | +16.3 ps | 0 | 0 | signed off, 118.5 min on one thread | `pnr` |
| `zci_bar_dvm` | 7,315 | 2,329 | +218.1 ps | +731.0 ps | +47.4 ps | +15.6 ps | 0 | 0 | signed off, 138.8 min on one thread | `pnr`, `pnr-retime` |
| `zci_snp` | not finished | | +3.7 ps after global route | | | | | | killed for memory in the 7th stubborn-tiles pass of detailed routing | `pnr` |
| `zci_sf` | not finished | | +31.7 ps after global route | | | | | | detailed routing stopped for memory | `pnr` |
| `zci_lbuf` | not finished | | +40.5 ps after global route | | | | | | in detailed routing (8,407 violations at 80% of a pass) when stopped | `pnr` |
| `zci_mem_if` | not finished | | +37.2 ps after global route | | | | | | in detailed routing when stopped | `pnr` |
| `zci_arb` | not finished | | -34.0 ps after global route, on `o_lbw`, whose output budget is 91.4 ps looser now | | | | | | a second run under the final budgets was killed for memory in detailed routing | `pnr` |
| `zci_regs` | not finished | | -27.7 ps after global route, into the syndrome log, under the final budgets | | | | | | detailed routing stopped for memory | `pnr` |
| `zci_ace_port` (reduced) | not finished | | -45.2 ps after global route, into the AR request queue from `i_ar_req_ready`, whose input budget is 79.5 ps looser now | | | | | | detailed routing stopped for memory | `pnr` |
| `zci_lite_port` (reduced) | not finished | | -30.8 ps after global route, on `o_aw_req`, whose output budget is 20.6 ps looser now | | | | | | detailed routing stopped for memory | `pnr` |
| `zci_trk` (reduced) | not finished | | +27.8 ps after clock tree synthesis | | | | | | stopped in global routing for memory and time | `pnr` |

The `zci_trk` run used the RTL before the registered QUOTA was reset to its
default value, and the `zci_snp`, `zci_sf`, `zci_lbuf`, `zci_ace_port` and
`zci_lite_port` runs were made before the last change of the budgets. None of
the unfinished layouts was run again after the last change.

### Gate-level checks

The joined netlist is too large for Icarus and Verilator, so the checks take
one unit's netlists at a time from a `make synth-hier` run, and a missing
netlist fails the check. `make gate-x` starts each variant netlist from X in
Icarus, with the macro models in `dv/macros` and the PDK's RVT cell models.
Reset is held low for 16 cycles, and every input except clock and reset is X.
After two cycles, the valid, PSEL and PENABLE inputs are driven low, as a
master in reset must drive them. The inputs that `zci_top` drives from outputs
checked in another unit (the register settings of `zci_regs` and the status
flags for init done, drained, barrier and DVM done) are driven to known values
after the same two cycles, once at all zeros and once at all ones. Every
valid, ready, interrupt and PSLVERR output, and every status output that
another unit takes, must then be 0 or 1 from the third reset cycle to 32
cycles after reset. `make gate-top` builds the top-level testbench in
Verilator with one unit's RTL replaced by a wrapper that picks its variant
netlist by parameter. Its C++ is compiled without optimization, because the
netlist makes the model several times larger. Verilator simulates two states,
so this run checks function and not X.

In Verilator the PDK's UDP flop updates with a blocking assignment, so RTL that
samples it can read the new value when Verilator evaluates the flop early
because of an apparent combinational loop (a netlist output bit buffered from
another, or the tracker's fan-out). `make gate-top` therefore keeps the PDK's
combinational cells and replaces its flop with the project's nonblocking model
in `dv/gate/seq_cells.v`, and fails on a flop cell that the model does not
cover. Before each build it runs a small probe in `dv/gate` that keeps such a
loop and must fail with the PDK flop and pass with the model. The PDK's UDP
flops are simulated by `make gate-x` in Icarus.

`make gate-x` and `make gate-top` were run on the netlists of the previous
release's `make synth-hier` run, before the repairs of this release, and not
again on the netlists of this release's run. Of the repaired RTL, only
`zci_snp` was checked, on the synthesis netlist of its layout (commit 7f30717,
with `GATE_SYN_DIR` set to a folder that names that netlist as the unit's one
variant): `gate-x` passes in 12 s, and `gate-top` ends `RandomTest` at cycle
8,239 with 1,111 model checks and no error, in 1,855 s on a shared machine.
`make gate-x` ran every unit and every variant, on eight cores shared with a
layout and CI. `make gate-top`
was run on the netlists of the same run for `zci_arb`, `zci_bar_dvm`,
`zci_mem_if` and `zci_snp`, and on netlists of the same RTL synthesized one variant at a
time for `zci_resp`, `zci_regs` and `zci_sf`. Every passing run ended
`RandomTest` at cycle 8,239 with 1,111 model checks and no error.

| Unit | `gate-x` | `gate-top` (`RandomTest`) |
|---|---|---|
| `zci_resp` | pass, 2 s | pass |
| `zci_regs` | pass, 7 s | pass |
| `zci_sf` (2 variants) | pass, 7 s | pass, done at cycle 8,239 |
| `zci_arb` | pass, 4 s | pass, 661 s |
| `zci_bar_dvm` | pass, 1 s | pass, 485 s |
| `zci_mem_if` | pass, 2 s | pass, 598 s |
| `zci_snp` | pass, 6 s | pass, 771 s |
| `zci_lbuf` | pass, 13 s | not run |
| `zci_lite_port` (4 variants) | pass, 118 s | not run |
| `zci_ace_port` (4 variants) | pass, 177 s | not run |
| `zci_trk` (2 variants) | pass, 226 s | not run |

## Protocol models

`make model` runs two rumur models (compiled with `gcc -O2 -mcx16`).

| Model | What it covers | States | Time |
|---|---|---|---|
| `dv/murphi/zci_msg.m` | two ACE masters with caches, one ACE-Lite master, the PoC and an AXI memory that reorders reads past open writes, one line; ReadShared, ReadClean, ReadUnique, CleanUnique, MakeUnique, CleanShared, CleanInvalid, MakeInvalid, ReadOnce, WriteUnique, WriteLineUnique, WriteBack, WriteClean, Evict, RACK and WACK, the CleanUnique race, the write-pending race in both orders, a snoop timeout with poison | 703,236 | 15 s with the other cores busy |
| `dv/murphi/zci_pipe.m` | one slice cycle by cycle with two request trackers and one eviction tracker, one set of two ways, three lines: the CAM chain, way locks, lookup timing and stale answers, victim choice, back-invalidation and the WriteBack bypass | 164,776 | 68 to 125 s on a quiet machine, 281 s on a loaded one |

Both check single writer, data value, filter inclusion and deadlock freedom. They
leave out more than one line in the message model (so DR-1 and the same-ID part
of DR-2), ReadNotSharedDirty, ReadNoSnoop, WriteNoSnoop, WriteEvict,
barriers, DVM, exclusives, CRRESP Error, memory errors and ECC, and
in the pipeline model poison, the degraded flag and a pseudo-LRU wider than one
bit. The microarchitecture document lists the rules they produced and the
decisions made where the plan was silent.

## Known issues

A test named here is run by `make test` and reported as an expected failure.

| Item | Reason |
|---|---|
| Unit timing alone | with the budgets of this release, the tracker slice alone misses by 479.9 ps, from `i_alloc_req`, whose net feeds every entry and the CAM and has no buffer tree in the synthesis netlist, so the BUFx2 that drives the input takes most of the path. Its register-to-register paths have +352.9 ps. The tracker is laid out at 9 trackers, where this net feeds 9 entries, so no layout shows that the buffered net of the full-size tracker meets its budget. Every other unit meets its budgets alone (`budgets`) |
| Port budget model | `make budgets` takes the worst bit of each bus and joins two buses when any of their bits are wired together, so a bus can carry a chain that none of its bits has, and such a budget is tighter than needed. The delay of the five gates of `zci_top` itself is not counted, and none of them is on a budgeted net in this release. Every net between units gets the same 150 ps whatever its length and fanout, and the split of a chain's slack counts the wire shares before a net as delay of the units upstream. The budgets of this release time the tracker, the ports, the arbiter, the filter and the line buffer from one netlist of each (`BUDGET_OVERRIDES`), the tracker from slice 0, ACE ports from port 3 and ACE-Lite ports from port 4, and the synthesis run they come from read part of the RTL before this release's changes (see Synthesis and layout) (`budgets`) |
| Layout | under the SDC and budgets of this release only `zci_resp` and `zci_bar_dvm` are signed off (`pnr`, `pnr-retime`), so `make pnr` fails. The layouts of `zci_snp`, `zci_sf`, `zci_lbuf`, `zci_mem_if`, `zci_arb`, `zci_regs`, the reduced ACE and ACE-Lite ports and the reduced tracker did not finish, most of them stopped or killed for memory in detailed routing with several routes at once on 24 GB. Their best figures are setup at WC after global route (see Synthesis and layout): `zci_ace_port` -45.2 ps, `zci_arb` -34.0 ps, `zci_lite_port` -30.8 ps and `zci_regs` -27.7 ps miss there, and the others have +3.7 to +40.5 ps. No setup at BC, hold or DRC figure exists for them. The tracker, the ACE ports and the ACE-Lite ports are laid out only at reduced sizes, which shorten the paths that fan out over their arrays. The assembled layout of the units is not timed, so the wire share is an allowance that no run checks, and a net from one unit to many (the QUAR output of `zci_regs` goes to twelve units) spans more than two neighbouring units |
| Tracker proofs partly unbounded | The hazard properties are proved unbounded only at 4 trackers and 2 lines, and without write-pending snoop answers and cancelled writes, so the write-pending bypass is checked only to depth 14 at 8 trackers. A hand-over tracker keeps its failed line in its CAM entry after its release until it retires, and the victim compare does not look at that line. The unbounded task checks the victim rule against the failed line only while the tracker holds it, and the stricter rule is checked only to depth 14. The retirement bound is checked to depth 32 at 3 trackers and is not proved unbounded. The `retire_unbounded` task (k-induction to depth 28 with the hazard invariants and invariants on owed answers, open waits and ages) fails its induction step from start states that no run from reset reaches, and it takes 25 to 70 minutes a run. Invariants on the first cycles after reset (a request up to 4 cycles old is in the lookup stage that its age gives, and nothing but the first lookups has started before the first filter answer) were tried in a copy of the harness. They removed the earlier failing starts, young trackers with fault events waiting and a lookup decided before its answer could come, and the step then failed from a start at cycle 2 in which a ReadShared sits behind a live ReadOnce of the same line at age 27. At 3 trackers with both reserves at 1 only one normal request can be live, but no invariant ties the harness's allocation flags (`can_normal_r`, `can_mu_r`) to the tracker counts. That invariant and those that bound the time left to a tracker by its age in each later step of its flow, replays and evictions included, are not written, and the first-cycle invariants are not in the harness because they slow the default `retire` task. An eviction tracker that fails by a snoop timeout, looks its line up again and hands over may take more than 26 cycles, which the bounded task does not reach because the earliest eviction is allocated in cycle 6 (found by reasoning, not run). The retirement check allocates only in the first 4 cycles and gives no write-pending snoop answer, no cancelled write and no stale or corrected filter answer |
| Lock rule of the victim check in the proofs | A copy of the tracker whose victim check ignores the registered locks (`v2_locks_r` in `zci_trk_decide`) was run again, outside the repository, on the RTL with the registered lookup decision. It passed the `hazard` task to 17 cycles and the `retire` task to 32 cycles, and `hazard_unbounded` proved it safe at 4 trackers without write-pending answers. The lock term is therefore not needed by any proof at these sizes, because a lock that only the victim check can see was taken in the decision cycle by a victim take of the same way, which has put a tracker on the victim line, and the line compare replays the lookup first. No proof task or harness assertion pins the lock term. The formal tasks do not read the concurrent assertions of the RTL, so the lock rule rests on `a_victim_way_unlocked` and `a_victim_not_locked` in simulation |
| Same-cycle victim way | a lookup decision counts the way that the victim check weighs in the same cycle as locked, because a quarantine that starts after the victim's answer can show that way free to a later lookup of its set. `tb_trk_hold.same_cycle_victim_way` quarantines the only holder of the victim way in the cycle of the victim's answer and allocates a second miss of the set 0 to 7 cycles after the first. With a gap of one cycle the second miss is answered with that way free in the cycle of the victim take, replays and takes the next way (`test`). The tracker has no quarantine input, so the quarantine is applied by the testbench's filter model, which masks the port out of its entries and answers again the lookups in flight. No copy of the tracker without the rule was run against this test, so it is not shown that the test fails without it, and no top-level test starts a quarantine in that window. The `hazard` proof checks the rule to depth 14, and `a_one_lock_per_way` checks it in simulation |
| Barrier cost | a memory barrier waits for the completion of every earlier transaction, as a synchronization barrier does, which is later than the point at which they become observable; while a barrier AW half is pending the write side of an ACE-Lite port takes AWs from its AW register every other cycle, and on both port kinds a second barrier AW waits at the head of the AW register, with the AWs behind it, until the first completes |
| Barrier pairing queue | a lone barrier half from a faulty master holds a pairing queue entry until its wait has counted ACK_TIMEOUT cycles, and the wait does not count while the master keeps a request offered or waiting on the other channel; with ACK_TIMEOUT = 0 four such halves stop that channel of the port until quarantine. `test_lone_barrier_halves` shows this on ACE port 1 and ACE-Lite port 6. After four lone AR halves the port takes two more ARs into its input register and then holds ARREADY low, while its AW channel, the other seven ports and their barriers carry on and nothing is logged. A software quarantine drops the halves and answers the waiting reads with SLVERR, and after the release the port pairs new barriers |
| DVM cost | each DVM message takes one extra cycle in the barrier and DVM unit, which registers its decode before taking it, and the fabric forwards one DVM message at a time |
| Held response before local answers | the local answers a quarantined port gives wait behind an R beat or B it holds, so a master that takes neither before or after its reset keeps the port from draining and the release waits, as it already does for the local answers alone. `test_held_response_containment` shows this for an R beat of ACE port 2 and a B of ACE-Lite port 5, with the local answer of the other channel and the traffic of the other seven ports not delayed. With no local answer owed, the release does not wait for a held beat: a probe of ACE-Lite port 5 saw the release take effect while its B was still offered, so the first B of the released port is the held one, which the reset master must recognize and drop |
| Owed acknowledge never sent | with the acknowledge timeouts only logged, a master that never sends an owed RACK or WACK has each later acknowledge absorbed in its place, so every later transaction on that channel waits out its timeout until quarantine or reset, as the specification describes. A held R beat or B that the master takes after the release owes its acknowledge in the same way |
| `test_late_snoop_reset` | the reset master sends the CR of a snoop it took before its reset after RELEASE is written, which the rules for ACE masters exclude. When that CR comes after the owed answers have lapsed, the port takes it as the answer to its next snoop, so the next reader of a line the master held dirty gets the memory value, and the master's own CR for that snoop is never taken |
| Release with SNOOP_TIMEOUT 0 | owed snoop answers lapse only after SNOOP_TIMEOUT cycles of silence, so with SNOOP_TIMEOUT at 0 the release of a port whose master was reset with an answer owed waits until SNOOP_TIMEOUT is set again (tested in the port unit test) |
| Eviction fault fields | a tracker's fault event takes its line, port and ID from the tracker when the fault picker logs it, not when it is raised. An eviction tracker with an event waiting therefore holds its next lookup, and with it the hand-over to the next victim, until the event is logged, which can take a round of the round-robin picker over every tracker with an event waiting. `tb_trk_hold.eviction_event_holds_handover` keeps a failed eviction's MEM_WRITE_ERROR waiting 43 cycles behind the write errors of 44 other trackers, where the lookup takes 7 cycles to reach its hand-over snoop (`test`), and checks the event's line, port, ID and channel and that the lookup and the hand-over come after the event is logged. A copy of the tracker without the hold fails it (M71, `dv/mutants/run.py --only`), because `a_event_line_kept` stops the simulation when the hand-over changes the line of the waiting event, and with the assertions turned off at run time the logged event names the handed-over line, and the lookup and the hand-over snoop come 40 and 33 cycles before the event is logged. The assertions `a_event_line_kept`, `a_event_port_kept` and `a_event_logged_fields` of `zci_trk_flt` check in every simulation that each waiting and logged event keeps the fields it was raised with |
| Sampled values in generate loops | Verilator 5.052 gives `$past` and `$stable` of a signal declared inside a generate loop the value of the loop's first copy, as a small probe module shows, which made the earlier form of `a_event_line_kept` fail on the first event of every tracker but tracker 0 although no line changed. No assertion uses that form now, and a check of this kind keeps its previous values in registers of its own |
| Degraded CleanShared requester | a CleanShared from an ACE port that misses in a degraded set names its requester, owner-unique when no snooped port kept a copy, whether or not the master holds the line, because the snoop answers cannot tell. Later requests to the line snoop that port, and a timeout of that snoop poisons the line, so a slow or faulty master can delay or poison a line it never held (the naming is checked by `DegradedMissRequesterTest`. In `test_degraded_requester_timeout` ACE port 3 sends such a CleanShared without holding the line, and the next read from another port snoops it, times out, gets SLVERR, poisons the line and quarantines port 3) |
| ECC count limits | a second uncorrectable word in a set that is already degraded, and a corrected word that an update overwrites before its scrub, are not counted; the side array keeps one degraded flag per set and no record per way |
| Lost poisoned way | in a set whose broken way held poison, every line without an entry reads SLVERR until a full-line write clears it, also a line whose memory copy was current when the set broke. The broken way keeps its poison copy, so it is never free and never a victim, and the set holds at most 15 entries and stays degraded until reset whatever DEGRADED_CLEAR does. A further full-line write takes the place of an earlier clean entry, whose line then reads SLVERR again, so a DMA that writes 16 or more lines of such a set with full-line WriteNoSnoop and reads them back with ReadNoSnoop gets SLVERR for at least one of them although memory holds its data (design review DR-31). Naming the lost line would need a separately protected copy of the tag of every poisoned entry. No test measures these false errors, and no test sends a multi-line WriteNoSnoop burst into such a set |
| Degraded clear | a set that a lookup found broken since the last clear walk read it stays degraded through the next clear walk, because the fabric cannot tell whether the word broke before or after the flush. The first DEGRADED_CLEAR after a filter error therefore normally leaves STATUS.DEGRADED at 1, and you must flush and clear again. Each slice keeps one such set for the running walk and one for the next, a walk restarted by a second DEGRADED_CLEAR keeps both, and a further one stops the walk clearing flags |
| DR-19 at the ports | the one-cycle overshoot of a lowered QUOTA cannot be seen at the ports, so `test_quota_change` checks only that no request taken after a QUOTA write finds its port above the new value |
| Eviction reserve at the ports | an eviction takes the highest free tracker at any load, so the memory IDs cannot show whether it used the eviction reserve, and `AllocationPressureTest` shows only eviction writes finishing while a read of tracker 55 or above is open. The reserves themselves are tested in the tracker unit tests (test plan, section Deadlock rules) |
| Gate-level coverage | `gate-top` was not run for the ports, the tracker and `zci_lbuf`. `gate-x` checks each unit with its inputs from other units taken as known after two reset cycles, which holds only if every unit passes, and the glue gates of `zci_top` are not simulated as a netlist. The filter array copy in the `zci_sf` gate wrapper is read-only, so tests that flip filter bits cannot run with that netlist. No test of `make test` runs the macro branch of the RAM wrappers with the models in `dv/macros`; a cross-check of the filter RTL with that branch against its netlist agreed on 1,474 responses but is not kept in the project. Icarus reports that it does not support `ifnone` in the asynchronous-reset flop models, which the netlists do not use |
| Side array | 2,048 x 32 bits spread over 16 register-file tiles, half of each tile unused |
| Write-pending bypass | a bypassing write stays linked in its line's chain until its predecessor releases, instead of being unlinked as the pipeline model does; ordering is kept, but a reserved tracker is held longer |
| DVM Complete behind reads | the DVM Complete timer of a target stands still, without a limit, in every cycle in which an AR waits at the head of the target's AR input register, because the target's DVM Complete may wait behind that AR or on the AR wires. A faulty target that keeps an AR waiting there, for example by streaming reads at memory speed ahead of its DVM Complete, holds the DVM Sync past DVM_TIMEOUT for as long as it does so, and nothing is logged (found by reasoning, not run) |
| Stray CD line after the next AC handshake | a CD line that a faulty master sends under a CR without DataTransfer is dropped whole when the port takes its first beat before the cycle in which the master takes the next AC. A stray line whose first beat comes in that cycle or later cannot be told apart from the next snoop's answer, because a master may send its first CD beat in the cycle of the AC handshake. If that snoop's CR has DataTransfer, the stray beats are passed on as its line with OKAY and no syndrome, so the requester gets the stray data for a line that the faulty master held, and the snoop's own line is dropped as stray. If its CR has no DataTransfer, the stray line is dropped |
| Stray line cut by a reset | when a stray CD line is cut by the reset of its master in a quarantine and the master takes the held next AC before SNOOP_TIMEOUT cycles of silence have passed, the first beats of the line it then owes are dropped as the stray line's rest, and the release waits up to one more SNOOP_TIMEOUT until the owed answers lapse. No data is affected, because the port is quarantined (found by reasoning, not run) |
| Lone barrier half behind a blocked channel | the wait of a lone barrier half stands still while the other channel of its port has a request offered or waiting in its input register. A master that breaks the two-part DVM rule can fill its read slots and keep its AR channel blocked, and a lone AW barrier half of that port then waits until a quarantine instead of timing out (found by reasoning, not run) |
| CI time | a `.ci/run` of this release took 61 minutes on a clean clone with an empty HOME, on eight cores shared with layout runs: 99 s for `make model`, 2,597 s for `make coverage` (254 passed, 1 expected failure) with `make lint` (279 s), `make elab` (181 s) and `make prove` (576 s) beside it, and about 16 minutes for `make mutants` (64 killed, M07, M20 and M23 equivalent). The half-hour aim of the requirements is not met, because `make coverage` alone takes about 43 minutes, most of it in the top-level tests and the build of the top-level model |
| File size | `zci_top.sv` (908 lines), `zci_trk.sv` (731), `zci_sf.sv` (655) and `zci_trk_decide.sv` (614), counted with declarations, comments and assertions, are past the 600-line split guideline, and `zci_regs.sv` (601) and `zci_port_rd_engine.sv` (600) are at it. `zci_top.sv` holds no logic, only the unit instances and their wiring. In `zci_trk.sv` the port list and the instances of the tracker's eleven parts take 464 lines, and the rest are the signals between them, the per-tracker request masks and the tracker-wide assertions. The other parts are 572 lines or fewer |
