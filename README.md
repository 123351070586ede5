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
 snoop engine: AC/CR/CD of the ACE ports <--> trackers of both slices
 registers: APB, timeouts, enables, quota, syndrome log, interrupt
```

The specification is in `doc/interface.rst` (ports, transactions, ordering,
errors, registers, reset), the design in `doc/microarchitecture.rst`, the test
plan in `doc/test_plan.rst` and the design review in `doc/design_review.rst`.
Software sees the registers through `sw/zci_regs.h`.

## Features in this release

- ReadShared, ReadClean, ReadNotSharedDirty and ReadUnique from the ACE ports,
  with snoops to the filter's holders, data from CD or memory, clean-on-share
  memory writes and PassDirty passed on for ReadUnique.
- WriteBack, WriteClean, WriteEvict and Evict from the ACE ports, on four
  reserved trackers per slice, with the write-pending snoop race handled by the
  WriteBack bypass.
- ReadNoSnoop, ReadOnce and WriteNoSnoop within one line from every port.
- Same-line serialization in each slice through a CAM chain, line release
  points by type, and the cross-slice same-ID stall of the ACE ports.
- Back-invalidation of filter victims with pseudo-LRU choice that skips locked
  and poisoned ways.
- Filter SECDED with correction, scrub and degraded-set marking, in a masked
  1R1W side array.
- Port checkers that answer illegal encodings, types not allowed on the port and
  malformed bursts locally with DECERR or SLVERR and the right beat count.
- Snoop timeout, RACK/WACK and R/B acceptance timeouts that log a syndrome.
- APB registers: version, status, port enables, quota, timeouts, interrupts,
  the 16-entry syndrome log and per-port fault counters.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with
the packages pinned in `dv/requirements.txt`, and rumur for the protocol models.

| Command | What it does |
|---|---|
| `make lint elab test` | the checks that CI runs (`.ci/run` installs the packages and calls this) |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys elaboration with checks for latches, loops and driver faults |
| `make test` | every unit and top-level test under `dv/` with pytest |
| `make model` | the rumur models in `dv/murphi/`, outside CI |
| `make mutants` | the mutant table in `dv/mutants/`, outside CI for now |
| `make synth` | OpenROAD-flow synthesis and timing at the slow corner, outside CI |

`make lint TOP=<unit>` and `make elab TOP=<unit>` check one unit alone. Build
output goes to `build/` (set `ZCI_BUILD` to move it).

## Measured results

All figures below were measured on this release. The make target named in
each row is the one that measured it.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Miss latency, idle fabric (`test_latency`) | 18 cycles + L | 14 cycles + L | `test` |
| Dirty-hit latency, idle fabric (`test_latency`) | 22 cycles + d | 22 cycles + d, met with no margin | `test` |
| Memory R channel busy, ACE-Lite read streams, L = 100, 20,000 cycles (`test_throughput`) | 90% on each port | 83.0% and 80.3%, missed | `test` |
| Containment with a fault-injecting port | 95% of faults logged | not measured, quarantine and the fault-injecting model are not built | none |
| Lint of the simulation and synthesis builds | no warning | no warning | `lint` |
| Yosys elaboration checks | no finding | no finding | `elab` |
| Mutants (deliberate one-line test bugs in copies of the RTL) | 30 drawn, at most 2 waived | 26 killed, 3 proved equivalent, 1 waived | `mutants` |
| Unit synthesis, worst setup slack at the slow corner before placement | no negative slack at 2,222 ps | 58.7 ps (`zci_trk`) to 763 ps, every unit met | `synth SYN_DESIGN=<unit>` |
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
| Dirty-hit latency | met at exactly 22 + d, so any added stage on the snoop data path misses it; an early snoop result (after every CR and the first CD beat) is planned |
| CleanUnique, MakeUnique, CleanShared, CleanInvalid, MakeInvalid | not built yet, answered SLVERR (NOT_SUPPORTED) by the port |
| WriteUnique, WriteLineUnique | not built yet, answered SLVERR |
| Barriers, DVM messages, DVM Sync and Complete | not built yet, answered SLVERR; the barrier and DVM rules of the second review (SR-3, SR-6) are specified but not built |
| Exclusive accesses | not built yet, any AxLOCK request is answered SLVERR |
| Multi-line non-snooping bursts | not split into lines yet, answered SLVERR |
| Quarantine and fault policy | not built yet: RACK, WACK, R and B acceptance timeouts only log, POLICY, RELEASE and QUARANTINE have no effect, and a port whose snoop timed out is never snooped again until reset while its other owner-unique lines are not poisoned |
| W data timeout (SR-5) | not built yet; a master that sends a WriteBack AW without its W data hangs the trackers that wait for that write |
| Degraded filter sets | the tracker ignores the degraded and uncorrectable flags, so a miss in a degraded set reads memory without the broadcast rebuild (DR-9) and a lost dirty copy can be returned stale with OKAY |
| Filter ECC events | not wired to the ECC counters and IRQ_STATUS.ECC_UNCORRECTABLE; DEGRADED_CLEAR has no effect |
| Back-invalidation faults | an eviction tracker cannot poison its victim line on a snoop timeout, CRRESP Error or failed write, because the way already holds the new tag; these are logged only |
| Late memory read error | an error on a memory read beat after the first is logged, but the completion has already gone out with OKAY |
| QoS arbitration | ARQOS and AWQOS are ignored, grants are round robin, and there is no hard starvation bound while class or quota room switches on and off |
| AW acceptance | a port takes an AW at most every other cycle |
| Whole-design synthesis | `make synth` on `zci_top` did not finish (about 1.0 million cells before mapping, mostly the port write buffers and slot tables in flops and the trackers); the port write buffers should move into register-file macros |
| Timing risks | the response return path from the port's beat request through the line buffer read pick into the macro address and the tracker's quota checks into the arbiter pick are the tightest unit paths (70.9 ps and 58.7 ps before placement) and are not timed across units |
| Mutants in CI | `make mutants` is not yet called by `.ci/run`, although every unit's tests pass, because a full run takes about 40 minutes on this machine; it is run by hand and its results are in the table |
| CI time | `.ci/run` takes about 17 minutes against the ten-minute aim, mostly the top-level model build and the top-level tests run one by one |
| Side array | 2,048 x 32 bits spread over 16 register-file tiles, half of each tile unused |
| Write-pending bypass | a bypassing write stays linked in its line's chain until its predecessor releases, instead of being unlinked as the pipeline model does; ordering is kept, but a reserved tracker is held longer |
