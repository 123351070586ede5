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
- Port checkers that answer illegal encodings, types not allowed on the port and
  malformed bursts locally with DECERR or SLVERR and the right beat count.
- Timeouts on every wait on an outside master (CR and CD, RACK, WACK, R and B
  acceptance, W data), each logging a syndrome and quarantining the port by
  POLICY. A quarantined port answers locally, drops its responses, cancels its
  incomplete writes, is never snooped, and has its owner-unique lines poisoned
  from the first cycle, made permanent by the filter walker. Software can
  quarantine and release a port.
- A port R engine that picks any ready slot each cycle, interleaves IDs across
  both slices (per port, by register) and returns a memory error on the beat
  it hit; a line buffer banked by beat parity.
- QoS arbitration per slice: AxQOS class, weighted round robin with per-port
  weights and an age limit.
- Memory and synchronization barriers on the ACE ports, completed across both
  slices, with WriteBack, WriteClean, WriteEvict, Evict and DVM Complete passing
  a pending barrier.
- DVM messages, two-part messages included, forwarded to the other ACE ports,
  and DVM Sync with per-target DVM Complete bookkeeping, three read slots kept
  for DVM Complete on each ACE port, and a DVM Complete timeout that pauses
  while the target waits on another port, capped at one snoop timeout.
- Exclusive accesses: CleanUnique exclusives for the ACE ports, and AXI
  exclusives (ReadNoSnoop and WriteNoSnoop, ReadOnce and WriteUnique) from every
  port with four monitors per port in each slice.
- Memory-update trackers that retire at memory B, with the port keeping their B
  and WACK order.
- APB registers: version, status, port enables, quota, timeouts, QoS weights and
  age, interleave control, interrupts, quarantine and release, the 16-entry
  syndrome log, per-port fault counters and ECC counters.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with
the packages pinned in `dv/requirements.txt`, and rumur for the protocol models.

| Command | What it does |
|---|---|
| `make lint elab test mutants` | the checks that CI runs (`.ci/run` installs the packages and calls them, with the mutants of every unit whose tests passed) |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys elaboration with checks for latches, loops and driver faults |
| `make test` | every unit and top-level test under `dv/` with pytest on `TEST_JOBS` workers (default `nproc`), each model built once |
| `make model` | the rumur models in `dv/murphi/`, outside CI |
| `make mutants` | the mutant table in `dv/mutants/`, each mutant against its unit test, `MUTANT_JOBS` at a time |
| `make synth` | OpenROAD-flow synthesis and timing at the slow corner, outside CI |
| `make synth-hier` | every unit synthesized alone, then `zci_top` around them, timed together, outside CI |

`make lint TOP=<unit>` and `make elab TOP=<unit>` check one unit alone. Build
output goes to `build/` (set `ZCI_BUILD` to move it).

## Measured results

All figures below were measured on this release. The make target named in
each row is the one that measured it.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Miss latency, idle fabric (`test_latency`) | 18 cycles + L | 14 cycles + L | `test` |
| Dirty-hit latency, idle fabric (`test_latency`) | 22 cycles + d | 21 cycles + d | `test` |
| Memory R channel busy, ACE-Lite read streams, L = 100, 20,000 cycles (`test_throughput`) | 90% on each port | 99.2% and 94.5% | `test` |
| Containment, faults logged with the right syndrome, one faulty ACE port (`test_containment_ace`) | 95% | 50 of 50 (100%), no data mismatch or hang on the other seven ports | `test` |
| Containment, faults logged with the right syndrome, one faulty ACE-Lite port (`test_containment_lite`) | 95% | 55 of 55 (100%), no data mismatch or hang on the other seven ports | `test` |
| Wait of a low-QoS request under high-QoS saturation (`test_qos`) | at most QOS_AGE + 15 cycles at the arbiter | 64 cycles over the idle latency with QOS_AGE = 64, and shares of 0.143, 0.285 and 0.571 for weights 1, 2 and 4 | `test` |
| Lint of the simulation and synthesis builds | no warning | no warning | `lint` |
| Yosys elaboration checks | no finding | no finding | `elab` |
| Mutants (deliberate one-line test bugs in copies of the RTL) | 30 drawn, at most 2 waived | 38 rows (8 of them drawn on the barrier and DVM unit and the exclusive monitors): 34 killed, 3 proved equivalent with eqy, 1 survivor waived (M19) | `mutants` |
| Unit synthesis, worst setup slack at the slow corner before placement | no negative slack at 2,222 ps | `zci_ace_port` +495.7 ps (62,053 cells, 9,199 flops); the other units were not resynthesized after this release's changes | `synth SYN_DESIGN=<unit>` |
| Whole-design synthesis | timed at 450 MHz | not finished, see the known issues | `synth` |

L is the memory latency measured at the memory port (AR handshake to the first R
beat) and d is the snooped master's delay (AC handshake to the later of its CR
handshake and first CD beat), as defined in the interface specification.

The mutant table with old text, new text, the catching test and the result of
every row is `dv/mutants/mutants.tsv`.

## Protocol models

`make model` runs two rumur models (compiled with `gcc -O2 -mcx16`).

| Model | What it covers | States | Time |
|---|---|---|---|
| `dv/murphi/zci_msg.m` | two ACE masters with caches, one ACE-Lite master, the PoC and an AXI memory that reorders reads past open writes, one line; ReadShared, ReadClean, ReadUnique, CleanUnique, MakeUnique, ReadOnce, WriteUnique, WriteLineUnique, WriteBack, WriteClean, Evict, RACK and WACK, the CleanUnique race, the write-pending race in both orders, a snoop timeout with poison | 208,780 | 5 to 10 s |
| `dv/murphi/zci_pipe.m` | one slice cycle by cycle with two request trackers and one eviction tracker, one set of two ways, three lines: the CAM chain, way locks, lookup timing and stale answers, victim choice, back-invalidation and the WriteBack bypass | 164,776 | 68 to 125 s |

Both check single writer, data value, filter inclusion and deadlock freedom. They
leave out more than one line in the message model (so DR-1 and the same-ID part
of DR-2), ReadNotSharedDirty, ReadNoSnoop, WriteNoSnoop, WriteEvict, cache
maintenance, barriers, DVM, exclusives, CRRESP Error, memory errors and ECC, and
in the pipeline model poison, the degraded flag and a pseudo-LRU wider than one
bit. The microarchitecture document lists the rules they produced and the
decisions made where the plan was silent.

## Known issues

A test named here is run by `make test` and reported as an expected failure.

| Item | Reason |
|---|---|
| `test_random_flow_reset` | after a reset under random traffic of every type, ReadOnce and ReadShared on two lines return a whole line that no write since the reset produced; not yet isolated between a fabric write path that keeps a write through reset and the testbench's memory delay |
| Barrier cost | a memory barrier waits for the completion of every earlier transaction, as a synchronization barrier does, which is later than the point at which they become observable; while a barrier AW half is pending an ACE port takes AWs every other cycle, and a second barrier AW waits until the first completes |
| Barrier half with an illegal encoding | a barrier half that fails a check other than PORT_ENABLE (an illegal AxDOMAIN or AxSNOOP, AxLOCK set) is answered locally and never paired, so that port's later barriers pair with the wrong half until the port is quarantined or the fabric is reset; other ports are not affected |
| Monitor clear of a bypassing write | the monitor clear of a WriteBack or WriteClean that bypasses waits for a cycle in which no lookup decision clears monitors, and its waiting tracker waits with it; a clearing decision in every cycle would delay it without bound (found by reasoning, never seen in a run) |
| DVM cost | each DVM message takes one extra cycle in the barrier and DVM unit, which registers its decode before taking it, and the fabric forwards one DVM message at a time |
| QUOTA change under traffic | the one-cycle overshoot of a lowered QUOTA (DR-19) is fixed and was checked by a run outside the suite, but no test in the suite changes QUOTA under traffic |
| QoS test | `test_qos` saturates the AR requests of one slice only; AW arbitration under QoS load is covered by the arbiter's unit tests alone |
| Whole-design synthesis | `make synth` on `zci_top` did not finish in two attempts; the second ran flat for over two hours on a machine loaded by other runs and was still in ABC when stopped, with no cell count or slack. Of the units synthesized alone on this release only `zci_ace_port` finished (62,053 cells, 9,199 flops, worst setup slack +495.7 ps at the slow corner before placement). `make synth-hier` was added to synthesize unit by unit but has not been run to the end |
| Timing risks | not timed across units: the path from the AW inputs through the checker's piece count to AWREADY, the short select from the arbiter's allocation register through the tracker's registered quota checks back into the pick, and the response path from the port beat request to the line buffer macro address |
| File size | `zci_port_rd.sv` (1,154 lines), `zci_trk.sv` (979), `zci_port_wr.sv` (964), `zci_trk_entry.sv` (887) and `zci_snp.sv` (812), counted with declarations, comments and assertions, are past the 600-line split guideline |
| ACE AW acceptance | an ACE port takes AWs back to back only while its write buffer has room for the largest write it accepts (four lines), so two ordinary writes in a row at most; Evicts can come every cycle |
| Late RACK or WACK after a timeout | after an ack timeout retires a transaction, a late RACK or WACK from the master is taken as the acknowledge of the next one |
| AC withdrawn at quarantine | the snoop engine masks ACVALID in the cycle a port is quarantined, so an offered snoop can be withdrawn without a handshake |
| Degraded clear | a new double-bit error in an already degraded set during a clear walk, with the broken way overwritten before the walker reaches the set, lets the flag be cleared while a line that lost its entry may be untracked (found by reasoning, not tested) |
| ECC events | the walker scrubs and finds errors without raising events, two lookups in flight to one set can both count one uncorrectable error, and a corrected error in the lookup that also finds a new uncorrectable one is not counted |
| Tracker lock hazard | a memory write error in the same cycle as the tracker's filter-update completion can clear its way lock just before the poison update is queued (found by reasoning, not tested) |
| Untested cases | a failed memory write of a dirty victim (the memory model cannot inject write errors), a rebuild of a lost poisoned way at the top level, a split burst with a poisoned piece, AW traffic in the QoS test; no tracker test checks `has_data` after a memory read error on a queued completion |
| Side array | 2,048 x 32 bits spread over 16 register-file tiles, half of each tile unused |
| Write-pending bypass | a bypassing write stays linked in its line's chain until its predecessor releases, instead of being unlinked as the pipeline model does; ordering is kept, but a reserved tracker is held longer |
| CI time | on a quiet machine `.ci/run` took 22 minutes: lint and elab about 4 minutes, `make test` 421 s and `make mutants` 661 s, against the half-hour aim; the tracker and filter mutants dominate `make mutants` because each builds its large unit model again |
