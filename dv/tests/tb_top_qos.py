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

from ace_defs import LINE_BYTES, READ_ENCODING, RESP_OKAY, Txn, line_address  # noqa: E402
from tb_top import ZciTest  # noqa: E402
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

    def __init__(self, dut):
        self.dut = dut
        self.cycles = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        lites = [(getattr(dut, f"lite{index}_arvalid"), getattr(dut, f"lite{index}_arready"),
                  getattr(dut, f"lite{index}_araddr")) for index in range(4)]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for valid, ready, addr in lites:
                if int(valid.value) and int(ready.value):
                    self.cycles.setdefault(int(addr.value), now())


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
