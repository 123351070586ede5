"""Request sampling of the functional coverage around quarantines"""

import logging
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))

from ace_defs import (  # noqa: E402
    REG_POLICY, REG_QUARANTINE, REG_RELEASE, REG_STATUS, REG_SYN_COUNT, REG_SYN_INFO, REG_SYN_POP, RESP_OKAY,
    RESP_SLVERR, SYN_POISON_READ, SYN_SNOOP_TIMEOUT, line_address,
)
from ref_model import RefModel  # noqa: E402
from zci_fcov import REG_PORT_ENABLE, FunctionalCoverage, decode_read  # noqa: E402

READ_SHARED = (0, 0b0001, 0b01)
LINE = line_address(0, 0x41, 0x101)


class Signal:
    def __init__(self, value):
        self.value = value


class Env:
    def __init__(self):
        self.ref = RefModel(seed=1)
        self.logger = logging.getLogger("test_zci_fcov")


class Clock:
    def __init__(self):
        self.cycle = 0

    def __call__(self):
        return self.cycle


def setup():
    clock = Clock()
    fcov = FunctionalCoverage(Env(), clock)
    return fcov, clock


def read(fcov, clock, port=0, ident=1):
    """Take one ReadShared AR of the line at the port."""
    clock.cycle += 1
    sig = {name: Signal(value) for name, value in (("araddr", LINE), ("arid", ident), ("arlen", 3), ("arsize", 4),
                                                     ("arburst", 1), ("arlock", 0))}
    fcov.sample_request(port, decode_read(*READ_SHARED), sig, "ar")


def answer(fcov, clock, resp, port=0, ident=1, offered=None):
    """Give the read its four R beats, all with resp."""
    for beat in range(4):
        clock.cycle += 1
        fcov.sample_response(port, "ar", ident, resp, beat == 3, clock.cycle if offered is None else offered)


def test_okay_answer_counts():
    fcov, clock = setup()
    read(fcov, clock)
    assert not fcov.requests
    answer(fcov, clock, RESP_OKAY)
    assert fcov.requests == {("ReadShared", "miss", "ACE")}


def test_error_answer_waits_for_proof():
    # A later OKAY beat at the port shows that it was not quarantined
    fcov, clock = setup()
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    assert not fcov.requests
    read(fcov, clock, ident=2)
    answer(fcov, clock, RESP_OKAY, ident=2)
    assert len(fcov.requests) == 1 and not fcov.suspects[0]

    # An OKAY beat on another port proves nothing for this one
    fcov, clock = setup()
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    read(fcov, clock, port=1)
    answer(fcov, clock, RESP_OKAY, port=1)
    assert len(fcov.suspects[0]) == 1

    # A STATUS read that shows the port quarantined drops it
    clock.cycle += 1
    fcov.sample_register(REG_STATUS, 1 | 1 << 8, clock.cycle)
    assert not fcov.suspects[0] and fcov.left_out


def test_quarantine_from_the_log():
    fcov, clock = setup()
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    fcov.sample_register(REG_SYN_COUNT, 1, clock.cycle)
    fcov.sample_register(REG_SYN_INFO, SYN_SNOOP_TIMEOUT | 0 << 8, clock.cycle)
    fcov.register_write(REG_SYN_POP, 0, done=False)
    assert not fcov.requests and not fcov.suspects[0]

    # The port's requests are not sampled until a read shows it released
    read(fcov, clock, ident=2)
    answer(fcov, clock, RESP_OKAY, ident=2)
    assert not fcov.requests
    fcov.register_write(REG_RELEASE, 1, done=False)
    clock.cycle += 100
    fcov.sample_register(REG_QUARANTINE, 0, clock.cycle)
    read(fcov, clock, ident=2)
    answer(fcov, clock, RESP_OKAY, ident=2)
    assert len(fcov.requests) == 1


def test_log_without_quarantine_proves():
    # A POISON_READ does not quarantine, so a read of the whole log proves the SLVERR
    fcov, clock = setup()
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    clock.cycle += 1
    fcov.sample_register(REG_SYN_COUNT, 1, clock.cycle)
    fcov.sample_register(REG_SYN_INFO, SYN_POISON_READ, clock.cycle)
    assert not fcov.requests
    fcov.register_write(REG_SYN_POP, 0, done=False)
    assert len(fcov.requests) == 1

    # Not when POLICY makes that code quarantine
    fcov, clock = setup()
    fcov.register_write(REG_POLICY, 1 << SYN_POISON_READ, done=False)
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    clock.cycle += 1
    fcov.sample_register(REG_SYN_COUNT, 1, clock.cycle)
    fcov.sample_register(REG_SYN_INFO, SYN_POISON_READ, clock.cycle)
    fcov.register_write(REG_SYN_POP, 0, done=False)
    assert not fcov.requests

    # Nor when an entry was popped unread
    fcov, clock = setup()
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    fcov.register_write(REG_SYN_POP, 0, done=False)
    clock.cycle += 1
    fcov.sample_register(REG_SYN_COUNT, 0, clock.cycle)
    assert not fcov.requests


def drain(fcov, clock, count):
    """Read the count, then read and pop that many entries that name no quarantine."""
    clock.cycle += 1
    fcov.sample_register(REG_SYN_COUNT, count, clock.cycle)
    for _ in range(count):
        clock.cycle += 1
        fcov.sample_register(REG_SYN_INFO, SYN_POISON_READ | 3 << 8, clock.cycle)
        fcov.register_write(REG_SYN_POP, 0, done=False)
        fcov.register_write(REG_SYN_POP, 0, done=True)


def test_drop_during_a_drain():
    # An error answer during a drain that began at 10 entries, with 6 left after it: the log may have been full
    fcov, clock = setup()
    clock.cycle += 1
    fcov.sample_register(REG_SYN_COUNT, 10, clock.cycle)
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    for _ in range(10):
        clock.cycle += 1
        fcov.sample_register(REG_SYN_INFO, SYN_POISON_READ | 3 << 8, clock.cycle)
        fcov.register_write(REG_SYN_POP, 0, done=False)
    drain(fcov, clock, 6)
    assert not fcov.requests and len(fcov.suspects[0]) == 1

    # With 4 left the log never held more than 14, so the answer counts
    fcov, clock = setup()
    clock.cycle += 1
    fcov.sample_register(REG_SYN_COUNT, 10, clock.cycle)
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    for _ in range(10):
        clock.cycle += 1
        fcov.sample_register(REG_SYN_INFO, SYN_POISON_READ | 3 << 8, clock.cycle)
        fcov.register_write(REG_SYN_POP, 0, done=False)
    drain(fcov, clock, 4)
    assert len(fcov.requests) == 1

    # Pops of earlier drains count toward the next one
    fcov, clock = setup()
    drain(fcov, clock, 8)
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    drain(fcov, clock, 7)
    assert not fcov.requests


def test_software_quarantine_and_open_requests():
    # A request still open at a QUARANTINE write never counts, whatever its answer
    fcov, clock = setup()
    read(fcov, clock)
    fcov.register_write(REG_QUARANTINE, 1, done=False)
    answer(fcov, clock, RESP_OKAY)
    assert not fcov.requests

    # An OKAY beat offered before an error answer proves nothing for that answer
    fcov, clock = setup()
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    read(fcov, clock, ident=3)
    answer(fcov, clock, RESP_OKAY, ident=3, offered=0)
    assert len(fcov.suspects[0]) == 1


def test_disabled_port():
    fcov, clock = setup()
    fcov.register_write(REG_PORT_ENABLE, 0xFE, done=False)
    read(fcov, clock)
    answer(fcov, clock, RESP_SLVERR)
    fcov.register_write(REG_PORT_ENABLE, 0xFF, done=True)
    read(fcov, clock)
    answer(fcov, clock, RESP_OKAY)
    assert len(fcov.requests) == 1 and not fcov.suspects[0]
