"""Top-level QoS arbitration test"""

import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge
from cocotbext.axi.axi_channels import AxiARTransaction

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ace_defs import LINE_BYTES, READ_ENCODING, RESP_OKAY, WRITE_ENCODING, Txn, line_address  # noqa: E402
from tb_top import FULL_STRB, ZciTest  # noqa: E402
from zci_env import now  # noqa: E402

REG_QOS_AGE = 0x028
REG_QOS_WEIGHT = 0x038

HIGH_PORTS = (4, 5, 6)
LOW_PORT = 7
WEIGHTS = {4: 1, 5: 2, 6: 4}
HIGH_QOS = 15
LOW_QOS = 0
QOS_AGE = 64
ROUND_ROBIN_SPAN = 15
HIGH_READS = 1800
HIGH_WORKERS = 24
LOW_READS = 24
IDLE_READS = 8
SHARE_TOLERANCE = 0.05
FIRST_ID = 0x80


def qos_line(port, number):
    """A distinct line of slice 0 for each port and number; the port sits in the tag."""
    return line_address(0, number % 2048, 0x800 | port << 4 | number // 2048)


class ArMonitor:
    """Cycle of the AR handshake of every line at the ACE-Lite ports."""

    channel = "ar"

    def __init__(self, dut):
        self.dut = dut
        self.cycles = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        name = self.channel
        lites = [(getattr(dut, f"lite{index}_{name}valid"), getattr(dut, f"lite{index}_{name}ready"),
                  getattr(dut, f"lite{index}_{name}addr")) for index in range(4)]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for valid, ready, addr in lites:
                if int(valid.value) and int(ready.value):
                    self.cycles.setdefault(int(addr.value), now())


class AwMonitor(ArMonitor):
    """Cycle of the AW handshake of every line at the ACE-Lite ports."""

    channel = "aw"


@pyuvm.test()
class QosTest(ZciTest):
    """Three high-QoS ACE-Lite ports saturate the arbiter of slice 0 with CleanShared requests under
    weights 1, 2 and 4, while a low-QoS port must still be served within the bound."""

    timeout_us = 20000

    async def clean_shared(self, agent, addr, qos, arid):
        """One CleanShared of a line with the given AxQOS; return (response, cycle of the R beat)."""
        user = agent.read_user(READ_ENCODING[Txn.CLEAN_SHARED])
        op = {"beats": [], "done": Event()}
        agent.raw_reads.setdefault(arid, []).append(op)
        await agent.master.read_if.ar_channel.send(AxiARTransaction(
            arid=arid, araddr=addr, arlen=3, arsize=4, arburst=1, arlock=0, arcache=0b0011, arprot=0, arqos=qos,
            arregion=0, aruser=user))
        await op["done"].wait()
        resps = [resp for _, resp, _ in op["beats"]]
        return max(resps, default=-1), now(), len(resps)

    async def worker(self, agent, numbers, arid, qos, done):
        while numbers:
            number = numbers.pop(0)
            addr = qos_line(agent.port, number)
            resp, cycle, beats = await self.clean_shared(agent, addr, qos, arid)
            self.expect(resp == RESP_OKAY and beats == 1, f"port {agent.port} CleanShared 0x{addr:x} got "
                        f"{beats} beats, response {resp}")
            done.append((addr, cycle))

    async def body(self):
        env = self.env
        monitor = ArMonitor(env.dut)
        weight_word = sum(WEIGHTS.get(port, 1) << 4 * port for port in range(8))
        await env.regs.write(REG_QOS_WEIGHT, weight_word)
        await env.regs.write(REG_QOS_AGE, QOS_AGE)
        self.expect(await env.regs.read(REG_QOS_WEIGHT) == weight_word, "QOS_WEIGHT does not read back")
        self.expect(await env.regs.read(REG_QOS_AGE) == QOS_AGE, "QOS_AGE does not read back")
        low_agent = env.lite[LOW_PORT - 4]

        # Latency of a low-QoS CleanShared on an idle fabric
        idle = []
        for number in range(IDLE_READS):
            addr = qos_line(LOW_PORT, 1000 + number)
            resp, cycle, _ = await self.clean_shared(low_agent, addr, LOW_QOS, FIRST_ID)
            idle.append(cycle - monitor.cycles[addr])
            await ClockCycles(env.dut.clk, 20)
        base = min(idle)
        self.log(f"idle CleanShared latency from the AR handshake to the R beat: {sorted(idle)} cycles")

        # Saturate the arbiter from three ports
        done = {port: [] for port in HIGH_PORTS + (LOW_PORT,)}
        tasks = []
        for port in HIGH_PORTS:
            agent = env.lite[port - 4]
            numbers = list(range(HIGH_READS))
            tasks += [cocotb.start_soon(self.worker(agent, numbers, FIRST_ID + index, HIGH_QOS, done[port]))
                      for index in range(HIGH_WORKERS)]
        await ClockCycles(env.dut.clk, 300)
        start = now()

        # Send low-QoS requests one at a time while the high ports stay backlogged
        low = []
        for number in range(LOW_READS):
            addr = qos_line(LOW_PORT, number)
            resp, cycle, beats = await self.clean_shared(low_agent, addr, LOW_QOS, FIRST_ID)
            self.expect(resp == RESP_OKAY and beats == 1, f"low-QoS CleanShared 0x{addr:x} got {beats} beats, "
                        f"response {resp}")
            low.append(cycle - monitor.cycles[addr])
            await ClockCycles(env.dut.clk, 5)
        end = now()
        for task in tasks:
            await task
        monitor.task.cancel()
        backlog_end = min(max(cycle for _, cycle in done[port]) for port in HIGH_PORTS)
        self.expect(backlog_end > end, f"a high-QoS port ran out of requests at cycle {backlog_end}, before the "
                    f"low-QoS requests ended at {end}")

        # Every low-QoS request within the bound
        bound = QOS_AGE + ROUND_ROBIN_SPAN
        waits = [latency - base for latency in low]
        self.log(f"low-QoS extra latency over idle ({base} cycles): min {min(waits)}, max {max(waits)}, "
                 f"bound QOS_AGE + {ROUND_ROBIN_SPAN} = {bound}")
        late = [wait for wait in waits if wait > bound]
        self.expect(not late, f"{len(late)} of {len(waits)} low-QoS requests waited longer than {bound} cycles: "
                    f"{late}")

        # Weighted shares while all three high ports were backlogged
        window_end = min(backlog_end, end)
        counts = {port: sum(1 for _, cycle in done[port] if start <= cycle <= window_end) for port in HIGH_PORTS}
        total = sum(counts.values())
        weight_sum = sum(WEIGHTS.values())
        self.log(f"grants from cycle {start} to {window_end}: {counts}, {total / max(1, window_end - start):.2f} "
                 f"per cycle")
        self.log("port  weight  expected  measured")
        for port in HIGH_PORTS:
            expected = WEIGHTS[port] / weight_sum
            measured = counts[port] / total if total else 0.0
            self.log(f"{port:>4} {WEIGHTS[port]:>7} {expected:>9.3f} {measured:>9.3f}")
            self.expect(total >= 200 and abs(measured - expected) <= SHARE_TOLERANCE,
                        f"port {port} completed {measured:.3f} of {total} requests, weight share {expected:.3f} "
                        f"(tolerance {SHARE_TOLERANCE})")


@pyuvm.test()
class QosWriteTest(QosTest):
    """AW requests under QoS load: a low-QoS port's writes are served within the bound while high-QoS
    CleanShared requests saturate slice 0, and its CleanShared requests are served while the high-QoS
    ports send writes as well."""

    async def write_line(self, agent, addr, qos, awid):
        """One full-line WriteNoSnoop with the given AxQOS; return (response, cycle of the B)."""
        payload = self.rng.randbytes(LINE_BYTES)
        user = agent.write_user(WRITE_ENCODING[Txn.WRITE_NO_SNOOP])
        start = now()
        result = await agent.master.write(addr, payload, awid=awid, qos=qos, user=user)
        self.env.ref.lite_write(addr, payload, FULL_STRB, start, now())
        return int(result.resp), now()

    async def read_loop(self, agent, arid):
        number = arid * 4096
        while not self.stop:
            number += 1
            addr = qos_line(agent.port, number % 2048 + 2048 * (arid % 4))
            resp, cycle, beats = await self.clean_shared(agent, addr, HIGH_QOS, FIRST_ID + arid)
            self.expect(resp == RESP_OKAY and beats == 1, f"port {agent.port} CleanShared 0x{addr:x} got "
                        f"{beats} beats, response {resp}")
            self.grants[agent.port].append(cycle)

    async def write_loop(self, agent, awid):
        number = 0
        while not self.stop:
            number += 1
            addr = qos_line(agent.port, 0x4000 + 64 * awid + number % 64)
            resp, cycle = await self.write_line(agent, addr, HIGH_QOS, FIRST_ID + awid)
            self.expect(resp == RESP_OKAY, f"port {agent.port} WriteNoSnoop 0x{addr:x} got response {resp}")
            self.writes[agent.port].append(cycle)

    async def saturate(self, with_writes):
        self.stop = False
        self.grants = {port: [] for port in HIGH_PORTS}
        self.writes = {port: [] for port in HIGH_PORTS}
        tasks = []
        for port in HIGH_PORTS:
            agent = self.env.lite[port - 4]
            tasks += [cocotb.start_soon(self.read_loop(agent, index)) for index in range(HIGH_WORKERS)]
            if with_writes:
                tasks += [cocotb.start_soon(self.write_loop(agent, index)) for index in range(8)]
        await ClockCycles(self.env.dut.clk, 300)
        return tasks

    async def settle(self, tasks):
        self.stop = True
        for task in tasks:
            await task

    def check_waits(self, what, latencies, base):
        bound = QOS_AGE + ROUND_ROBIN_SPAN
        waits = [latency - base for latency in latencies]
        self.log(f"{what}: extra latency over idle ({base} cycles) min {min(waits)}, max {max(waits)}, bound "
                 f"QOS_AGE + {ROUND_ROBIN_SPAN} = {bound}")
        late = [wait for wait in waits if wait > bound]
        self.expect(not late, f"{what}: {len(late)} of {len(waits)} requests waited longer than {bound} cycles: "
                    f"{late}")

    async def body(self):
        env = self.env
        ar_monitor = ArMonitor(env.dut)
        aw_monitor = AwMonitor(env.dut)
        weight_word = sum(WEIGHTS.get(port, 1) << 4 * port for port in range(8))
        await env.regs.write(REG_QOS_WEIGHT, weight_word)
        await env.regs.write(REG_QOS_AGE, QOS_AGE)
        low_agent = env.lite[LOW_PORT - 4]

        # Latency of a low-QoS write and CleanShared on an idle fabric
        idle_writes, idle_reads = [], []
        for number in range(IDLE_READS):
            addr = qos_line(LOW_PORT, 1100 + number)
            _, cycle = await self.write_line(low_agent, addr, LOW_QOS, FIRST_ID)
            idle_writes.append(cycle - aw_monitor.cycles[addr])
            addr = qos_line(LOW_PORT, 1000 + number)
            _, cycle, _ = await self.clean_shared(low_agent, addr, LOW_QOS, FIRST_ID)
            idle_reads.append(cycle - ar_monitor.cycles[addr])
            await ClockCycles(env.dut.clk, 20)
        self.log(f"idle latency, WriteNoSnoop AW to B {sorted(idle_writes)}, CleanShared AR to R {sorted(idle_reads)}")

        # Low-QoS writes while high-QoS CleanShared requests saturate the arbiter
        tasks = await self.saturate(with_writes=False)
        latencies = []
        for number in range(LOW_READS):
            addr = qos_line(LOW_PORT, 1200 + number)
            resp, cycle = await self.write_line(low_agent, addr, LOW_QOS, FIRST_ID)
            self.expect(resp == RESP_OKAY, f"low-QoS WriteNoSnoop 0x{addr:x} got response {resp}")
            latencies.append(cycle - aw_monitor.cycles[addr])
            await ClockCycles(env.dut.clk, 5)
        self.expect(all(self.grants[port] and self.grants[port][-1] >= now() - 100 for port in HIGH_PORTS),
                    "a high-QoS port stopped before the low-QoS writes ended")
        await self.settle(tasks)
        self.check_waits("low-QoS writes under high-QoS reads", latencies, min(idle_writes))

        # Low-QoS CleanShared requests while the high-QoS ports send reads and writes
        tasks = await self.saturate(with_writes=True)
        start = now()
        latencies = []
        for number in range(LOW_READS):
            addr = qos_line(LOW_PORT, 1300 + number)
            resp, cycle, beats = await self.clean_shared(low_agent, addr, LOW_QOS, FIRST_ID)
            self.expect(resp == RESP_OKAY and beats == 1, f"low-QoS CleanShared 0x{addr:x} got {beats} beats, "
                        f"response {resp}")
            latencies.append(cycle - ar_monitor.cycles[addr])
            await ClockCycles(env.dut.clk, 5)
        end = now()
        await self.settle(tasks)
        ar_monitor.task.cancel()
        aw_monitor.task.cancel()
        self.check_waits("low-QoS CleanShared under high-QoS reads and writes", latencies, min(idle_reads))
        for port in HIGH_PORTS:
            reads = sum(1 for cycle in self.grants[port] if start <= cycle <= end)
            writes = sum(1 for cycle in self.writes[port] if start <= cycle <= end)
            self.log(f"port {port} (weight {WEIGHTS[port]}): {reads} CleanShared and {writes} WriteNoSnoop done "
                     f"from cycle {start} to {end}")
            self.expect(writes > 0, f"high-QoS port {port} finished no write while its reads saturated slice 0")
