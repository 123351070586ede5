"""Tracker tests of the eviction lookup hold and the same-cycle victim way."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb_trk import expect, fill_set, start  # noqa: E402
from trk_model import (  # noqa: E402
    READ_NO_SNOOP, READ_SHARED, SNP_CLEAN_INVALID, SYN_MEM_READ_ERROR, SYN_MEM_WRITE_ERROR,
    WAYS, WRITE_NO_SNOOP, line_of, tag_of,
)

CHAN_AW = 1
FAILING_READS = 11
FAILING_WRITES = 44
STREAM_START = 90
WRITES_BEHIND = 30
QUARANTINED = 2


class Stamps:
    """Filter traffic and logged events with the harness cycle of each."""

    def __init__(self, h):
        self.h = h
        self.lookups = []
        self.answers = []
        self.updates = []
        self.evictions = []
        self.steps = []
        self.quarantined = set()

        # Stamp every logged event
        faults = StampedList(h)
        faults.extend(h.faults)
        h.faults = faults

        # Keep the request in each answer, so that a quarantine can answer it again
        self.plain_lookup = h.filter.lookup

        def lookup(line, lock_mask, trk):
            rsp = self.plain_lookup(line, lock_mask, trk)
            rsp.update(_line=line, _mask=lock_mask)
            self.lookups.append({"cycle": h.cycle, "trk": trk, "line": line, "mask": lock_mask})
            return rsp

        h.filter.lookup = lookup

        # Pass every update through the quarantine mask
        plain_update = h.filter.update

        def update(set_index, way, entry, touch):
            entry = dict(entry)
            for port in self.quarantined:
                mask_entry(entry, port)
            self.updates.append({"cycle": h.cycle, "set": set_index, "way": way, "entry": dict(entry)})
            plain_update(set_index, way, entry, touch)

        h.filter.update = update

        # Run the test steps, then note the answers given in this cycle
        plain_handshakes = h.handshakes

        def handshakes():
            for step in list(self.steps):
                step()
            for lookup_entry in h.inflight:
                if lookup_entry["due"] == h.cycle:
                    self.answers.append({"cycle": h.cycle, **lookup_entry["rsp"]})
            plain_handshakes()

        h.handshakes = handshakes

        # Note the cycles in which a victim check takes an eviction
        plain_sample = h.sample_checks

        def sample_checks():
            if int(h.dut.evict_go.value):
                self.evictions.append(h.cycle)
            plain_sample()

        h.sample_checks = sample_checks

    def quarantine(self, port):
        """Mask a port out of every entry from this cycle on, as the filter does for i_quar."""
        h = self.h
        self.quarantined.add(port)
        h.timeout_ports.add(port)
        for ways in h.filter.sets.values():
            for entry in ways:
                mask_entry(entry, port)

        # Reset the port's master
        h.cache[port].clear()

        # Answer again every lookup answered after this cycle
        for lookup_entry in h.inflight:
            if lookup_entry["due"] > h.cycle:
                old = lookup_entry["rsp"]
                rsp = self.plain_lookup(old["_line"], old["_mask"], old["trk"])
                rsp.update(_line=old["_line"], _mask=old["_mask"], stale=old.get("stale", 0))
                lookup_entry["rsp"] = rsp

    def release(self, port):
        self.quarantined.discard(port)
        self.h.timeout_ports.discard(port)


class StampedList(list):
    def __init__(self, h):
        super().__init__()
        self.h = h

    def append(self, item):
        item["cycle"] = self.h.cycle
        super().append(item)


def mask_entry(entry, port):
    """Clear a quarantined port's presence bit, and poison an entry that names it owner-unique."""
    if not entry["presence"] >> port & 1:
        return
    if entry["owner_unique"]:
        entry["poison"] = 1
        entry["owner_unique"] = 0
    entry["presence"] &= ~(1 << port)


def events_waiting(h):
    sent = h.errors_sent[SYN_MEM_READ_ERROR] + h.errors_sent[SYN_MEM_WRITE_ERROR]
    logged = sum(1 for f in h.faults if f["code"] in (SYN_MEM_READ_ERROR, SYN_MEM_WRITE_ERROR))
    return sent - logged


@cocotb.test()
async def eviction_event_holds_handover(dut):
    """A failed eviction hands its next victim over only after its write error is logged."""
    h = await start(dut, mem_latency=(10, 10), snoop_delay=(2, 2))
    stamps = Stamps(h)
    lines = fill_set(h, 5)
    victim = lines[0]
    h.write_error_lines.add(victim)

    # Start the eviction, then fill every other normal tracker with a failing read or write
    dut._log.info(f"Miss in a full set whose dirty victim write fails, with {FAILING_READS} failing reads "
                  f"and {FAILING_WRITES} failing writes on the other normal trackers")
    miss = h.issue(0, READ_SHARED, line_of(5, 0x777))
    txs = [miss]
    for index in range(FAILING_READS):
        line = line_of(40 + index, 0x900)
        h.read_error_lines.add(line)
        txs.append(h.issue(4 + index % 4, READ_NO_SNOOP, line))
    for index in range(FAILING_WRITES):
        line = line_of(80 + index, 0xA00)
        h.write_error_lines.add(line)
        txs.append(h.issue(4 + (index + 1) % 4, WRITE_NO_SNOOP, line))

    # Hold the memory answers until every request is in memory. From STREAM_START the read beats go
    # out beat by beat across the reads, and the write errors of ascending trackers follow one a
    # cycle, so the round-robin fault picker always has a write tracker waiting between its pointer
    # and the eviction tracker, which is the highest.
    gate = {}

    def hold_memory():
        if h.cycle < STREAM_START:
            for queue in (h.rbeats, h.mem_bs):
                for index, entry in enumerate(queue):
                    queue[index] = (max(entry[0], STREAM_START),) + entry[1:]
        if h.cycle == STREAM_START - 1:
            beats = sorted(h.rbeats, key=lambda entry: entry[2])
            h.rbeats.clear()
            h.rbeats.extend(beats)

        # Take the victim's B out of the queue
        if "held" not in gate and "released" not in gate:
            for entry in list(h.mem_bs):
                if entry[2] == victim:
                    h.mem_bs.remove(entry)
                    gate["held"] = entry
                    gate["held_at"] = h.cycle

        # Give it next once the picker has logged a write error and many more are queued
        writes_logged = [f for f in h.faults if f["code"] == SYN_MEM_WRITE_ERROR]
        writes_queued = sum(1 for entry in h.mem_bs if entry[5])
        late = h.cycle >= STREAM_START + 400
        if "held" in gate and ((writes_logged and writes_queued >= WRITES_BEHIND) or late):
            entry = gate.pop("held")
            h.mem_bs.appendleft((h.cycle,) + entry[1:])
            gate["released"] = h.cycle
            gate["queued"] = writes_queued
            gate["waiting"] = events_waiting(h)

    stamps.steps.append(hold_memory)
    await h.wait_for(txs, limit=6000)

    # Find the eviction tracker, its failed write and its event
    evictions = [trk for _, trk, line, kind, _ in h.snoops if line == victim and kind == SNP_CLEAN_INVALID]
    expect(h, len(evictions) == 1, f"eviction snoops of the victim: {evictions}")
    expect(h, "released" in gate, f"the victim write got no B: {gate}")
    if len(evictions) != 1 or "released" not in gate:
        h.finish()
        return
    evictor = evictions[0]
    failed = [cycle for cycle, trk, line in h.mem_b_log if trk == evictor and line == victim]
    events = [f for f in h.faults if f["code"] == SYN_MEM_WRITE_ERROR and f["id"] == evictor]

    # Find its next lookup and the snoop of the line handed over to it
    after = failed[0] if failed else 0
    lookups = [entry for entry in stamps.lookups if entry["trk"] == evictor and entry["cycle"] > after]
    handovers = [(cycle, line, targets) for cycle, trk, line, kind, targets in h.snoops
                 if trk == evictor and line != victim]
    dut._log.info(f"  eviction tracker {evictor}: victim B held from cycle {gate['held_at']}, given at cycle "
                  f"{gate['released']} with {gate['waiting']} events waiting and {gate['queued']} write "
                  f"errors queued behind it")
    dut._log.info(f"  write error B at {failed}, events (cycle, line, port) "
                  f"{[(f['cycle'], hex(f['addr'] >> 6), f['port']) for f in events]}")
    dut._log.info(f"  lookups (cycle, line) {[(entry['cycle'], hex(entry['line'])) for entry in lookups]}, "
                  f"hand-over snoops (cycle, line, targets) "
                  f"{[(cycle, hex(line), targets) for cycle, line, targets in handovers]}")
    expect(h, gate["queued"] >= WRITES_BEHIND,
           f"the victim's B came with only {gate['queued']} write errors queued behind it")
    found = len(failed) == 1 and len(events) == 1 and lookups and handovers
    expect(h, found, "expected one failed write, one event, a lookup and a hand-over of the eviction tracker")
    if not found:
        h.finish()
        return

    # Check the event against the rule for a back-invalidation's write error
    event = events[0]
    expect(h, event["addr"] >> 6 == victim and event["port"] == 1 and event["chan"] == CHAN_AW,
           f"event {event}, expected line {victim:#x}, port 1, channel AW, ID {evictor}")

    # Check that the lookup and the hand-over wait for the event, and that the wait was long enough
    logged_at = event["cycle"]
    lookup_at = lookups[0]["cycle"]
    handover_at, handed, targets = handovers[0]
    wait = logged_at - failed[0]
    path = handover_at - lookup_at
    dut._log.info(f"  the event waited {wait} cycles in the picker, and the lookup took {path} cycles to "
                  f"the hand-over snoop")
    expect(h, lookup_at >= logged_at,
           f"lookup at cycle {lookup_at}, before the event was logged at {logged_at}")
    expect(h, handover_at > logged_at,
           f"hand-over snoop at cycle {handover_at}, before the event was logged at {logged_at}")
    expect(h, wait > path + 1,
           f"the event waited {wait} cycles, which a lookup from the cycle after the error needs to "
           f"reach its hand-over ({path} + 1)")

    # Check the hand-over: the poisoned line takes the pseudo-LRU way, whose line is evicted in turn
    expect(h, lookups[0]["line"] == victim, f"the eviction tracker looked up {lookups[0]['line']:#x}")
    expect(h, handed == lines[1] and targets == 0b10,
           f"hand-over snooped {handed:#x} at {targets:04b}, expected {lines[1]:#x} at port 1")
    way, entry = h.filter.find(victim)
    expect(h, way == 1 and entry["poison"] == 1 and entry["presence"] == 0,
           f"failed victim in way {way} with {entry}")
    expect(h, h.filter.find(handed)[1] is None, "the handed-over line kept its entry")
    h.cache[1].pop(handed, None)
    h.finish()


@cocotb.test()
async def same_cycle_victim_way(dut):
    """A way shown free by a quarantine in the cycle of its victim take is not taken by another miss."""
    h = await start(dut, snoop_delay=(2, 2), mem_latency=(10, 10))
    stamps = Stamps(h)
    reached = []
    dut._log.info(f"Two misses into a full set, port {QUARANTINED} quarantined in the cycle of the first "
                  "answer, the second miss allocated 0 to 7 cycles after the first")
    for gap in range(8):
        set_index = 100 + gap
        lines = [line_of(set_index, 0x300 + way) for way in range(WAYS)]
        h.preload({QUARANTINED: "SC"}, lines[0], way=0)
        for way in range(1, WAYS):
            h.preload({3: "SC"}, lines[way], way=way)
        first = h.issue(0, READ_SHARED, line_of(set_index, 0x777))
        second = h.issue(1, READ_SHARED, line_of(set_index, 0x778), hold=True)

        # Quarantine the only holder of way 0 in the cycle the first miss is answered
        gate = {}

        def quarantine_at_answer(first=first, gate=gate):
            if "at" in gate or first.trk is None:
                return
            for lookup_entry in h.inflight:
                if lookup_entry["due"] == h.cycle and lookup_entry["rsp"]["trk"] == first.trk:
                    stamps.quarantine(QUARANTINED)
                    gate["at"] = h.cycle

        stamps.steps.append(quarantine_at_answer)
        while first.alloc_cycle is None:
            await h.cycles(1)
        await h.cycles(gap)
        second.hold = False
        await h.wait_for([first, second], limit=3000)
        stamps.steps.remove(quarantine_at_answer)
        stamps.release(QUARANTINED)

        # Find the way each miss wrote, the answer it acted on and the victim take of the first
        answers = {tx.line: [a for a in stamps.answers if a["_line"] == tx.line] for tx in (first, second)}
        takes = {}
        for tx in (first, second):
            written = [u for u in stamps.updates
                       if u["set"] == set_index and u["entry"]["tag"] == tag_of(tx.line)]
            acted = [a for a in answers[tx.line] if written and a["cycle"] < written[0]["cycle"]]
            if acted:
                takes[tx.line] = (written[0]["way"], acted[-1]["cycle"], written[0]["cycle"])
        expect(h, len(takes) == 2, f"gap {gap}: filter updates of the two misses {takes}")
        if len(takes) != 2:
            break
        first_way, first_decided, first_written = takes[first.line]
        second_way, _, second_written = takes[second.line]
        take_at = next((cycle for cycle in stamps.evictions if cycle > first_decided), None)
        read_at = next((cycle for cycle, _, line in h.mem_reads if line == first.line), None)
        summary = []
        for a in answers[second.line]:
            kind = "free" if a.get("free_valid") else "victim" if a.get("victim_valid") else "none"
            way = a.get("free_way") if a.get("free_valid") else a.get("victim_way")
            summary.append((a["cycle"], kind, way, f"{a['_mask']:04x}"))
        dut._log.info(f"  gap {gap}: quarantine at {gate.get('at')}, first miss answered at {first_decided}, "
                      f"takes way {first_way} at {take_at} (memory read at {read_at}) and writes it at "
                      f"{first_written}; second miss answers (cycle, kind, way, lock mask) {summary}, "
                      f"writes way {second_way} at {second_written}")

        # Check that both lines are in the filter, each in its own way
        first_entry = h.filter.find(first.line)[1]
        second_entry = h.filter.find(second.line)[1]
        expect(h, first_way != second_way, f"gap {gap}: both misses wrote way {first_way}")
        expect(h, first_entry is not None and first_entry["presence"] == 0b1,
               f"gap {gap}: first entry {first_entry}")
        expect(h, second_entry is not None and second_entry["presence"] == 0b10,
               f"gap {gap}: second entry {second_entry}")

        # Check that way 0 shown free while the first miss holds it is replayed, not taken
        for answer in answers[second.line] if first_way == 0 and take_at is not None else []:
            free = answer.get("free_valid") and answer.get("free_way") == 0 and not answer["_mask"] & 1
            if not free or not take_at <= answer["cycle"] <= first_written:
                continue
            replays = [a for a in answers[second.line] if a["cycle"] > answer["cycle"]]
            dut._log.info(f"  gap {gap}: way 0 shown free at cycle {answer['cycle']}, locked from cycle "
                          f"{take_at}, {len(replays)} later answers")
            expect(h, replays and second_way != 0,
                   f"gap {gap}: the second miss took way 0 at cycle {answer['cycle']}")
            if answer["cycle"] == take_at and first_decided <= gate.get("at", -1) < answer["cycle"]:
                reached.append(gap)
        for line in lines:
            if h.filter.find(line)[1] is None:
                h.cache[3].pop(line, None)

    dut._log.info(f"Way 0 shown free in the cycle of its victim take at gaps {reached}")
    expect(h, reached, "no answer showed way 0 free to the second miss in the cycle of the victim take")
    h.finish()
