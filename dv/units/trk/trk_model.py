"""Field layouts and reference models for the tracker testbench."""

NUM_TRK = 64
NUM_ACE = 4
NUM_PORTS = 8
SETS = 2048
WAYS = 16

# Transaction types
READ_NO_SNOOP = 0
READ_ONCE = 1
READ_CLEAN = 2
READ_NOT_SHARED_DIRTY = 3
READ_SHARED = 4
READ_UNIQUE = 5
CLEAN_UNIQUE = 6
MAKE_UNIQUE = 7
CLEAN_SHARED = 8
CLEAN_INVALID = 9
MAKE_INVALID = 10
WRITE_NO_SNOOP = 16
WRITE_UNIQUE = 17
WRITE_LINE_UNIQUE = 18
WRITE_CLEAN = 19
WRITE_BACK = 20
EVICT = 21
WRITE_EVICT = 22

READ_SHARED_FAMILY = (READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED)
COHERENT_READS = READ_SHARED_FAMILY + (READ_UNIQUE,)
MEM_UPDATES = (WRITE_BACK, WRITE_CLEAN, WRITE_EVICT)
WRITES = (WRITE_NO_SNOOP, WRITE_UNIQUE, WRITE_LINE_UNIQUE, WRITE_CLEAN, WRITE_BACK, EVICT,
          WRITE_EVICT)
DATALESS = (CLEAN_UNIQUE, MAKE_UNIQUE, CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID)
UNIQUE_WRITES = (WRITE_UNIQUE, WRITE_LINE_UNIQUE)

# Snoop types
SNP_READ_ONCE = 0b0000
SNP_READ_SHARED = 0b0001
SNP_READ_CLEAN = 0b0010
SNP_READ_NOT_SHARED_DIRTY = 0b0011
SNP_READ_UNIQUE = 0b0111
SNP_CLEAN_SHARED = 0b1000
SNP_CLEAN_INVALID = 0b1001
SNP_MAKE_INVALID = 0b1101
INVALIDATING_SNOOPS = (SNP_READ_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID)
SNOOP_OF = {
    READ_ONCE: SNP_READ_ONCE,
    READ_SHARED: SNP_READ_SHARED,
    READ_CLEAN: SNP_READ_CLEAN,
    READ_NOT_SHARED_DIRTY: SNP_READ_NOT_SHARED_DIRTY,
    READ_UNIQUE: SNP_READ_UNIQUE,
    CLEAN_UNIQUE: SNP_CLEAN_INVALID,
    MAKE_UNIQUE: SNP_MAKE_INVALID,
    CLEAN_SHARED: SNP_CLEAN_SHARED,
    CLEAN_INVALID: SNP_CLEAN_INVALID,
    MAKE_INVALID: SNP_MAKE_INVALID,
    WRITE_UNIQUE: SNP_CLEAN_INVALID,
    WRITE_LINE_UNIQUE: SNP_MAKE_INVALID,
}

# Responses and syndromes
OKAY = 0
EXOKAY = 1
SLVERR = 2
SYN_SNOOP_PROTOCOL = 15
SYN_SNOOP_TIMEOUT = 13
SYN_POISON_READ = 19
SYN_MEM_READ_ERROR = 20
SYN_MEM_WRITE_ERROR = 21
SYN_ALL_WAYS_POISONED = 25
CHAN_AR = 0
CHAN_AW = 1
CHAN_CR = 6


class Packed:
    """Packed struct with fields listed from the most significant."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


ENTRY = Packed(("tag", 22), ("presence", 4), ("owner_unique", 1), ("poison", 1))
REQ = Packed(
    ("txn", 5), ("addr", 40), ("port", 3), ("slot", 5), ("id", 8), ("qos", 4), ("prot", 3),
    ("excl", 1), ("full_line", 1), ("wbuf_line", 4),
)
LKP_REQ = Packed(("trk", 6), ("line", 34), ("lock_mask", WAYS))
LKP_RSP = Packed(
    ("trk", 6), ("hit", 1), ("hit_way", 4), ("hit_entry", ENTRY.width), ("free_valid", 1),
    ("free_way", 4), ("victim_valid", 1), ("victim_way", 4), ("victim_entry", ENTRY.width),
    ("no_way", 1), ("stale", 1), ("degraded", 1), ("lost_poison", 1), ("ecc_corrected", 1),
    ("ecc_uncorrectable", 1),
)
UPD = Packed(("set", 11), ("way", 4), ("entry", ENTRY.width), ("touch", 1))
SNP_REQ = Packed(("trk", 6), ("addr", 40), ("snoop", 4), ("targets", 4), ("prot", 3))
SNP_RSP = Packed(
    ("trk", 6), ("kept", 4), ("was_unique", 4), ("pass_dirty", 4), ("data", 4), ("wpend", 4),
    ("error", 4), ("timeout", 4), ("gone", 4),
)
MEM_REQ = Packed(("trk", 6), ("line", 34), ("prot", 3))
WCANCEL = Packed(("port", 3), ("line", 34))
RBEAT = Packed(("trk", 6), ("beat", 2), ("last", 1), ("err", 1))
MEM_B = Packed(("trk", 6), ("err", 1))
CPL = Packed(("port", 3), ("slot", 5), ("trk", 6), ("is_write", 1), ("has_data", 1), ("resp", 4))
FLT = Packed(("code", 5), ("port", 3), ("id", 8), ("addr", 40), ("chan", 3))


def snoop_protocol_ports(snoop, rsp):
    """Ports that kept a copy under an invalidating snoop, each logged as SNOOP_PROTOCOL.

    A port that timed out, failed or had a write pending is not counted.
    """
    if snoop not in INVALIDATING_SNOOPS:
        return []
    kept = rsp.get("kept", 0) & ~(rsp.get("timeout", 0) | rsp.get("error", 0) | rsp.get("wpend", 0))
    return [port for port in range(NUM_ACE) if kept >> port & 1]


def gone_owner_event(txn, port, ident, line):
    """POISON_READ of a request that finds its line owner-unique at a port out of snoops.

    The request is answered SLVERR as for a poisoned line and the event names the request.
    """
    chan = CHAN_AW if txn in WRITES else CHAN_AR
    return {"code": SYN_POISON_READ, "port": port, "id": ident, "addr": line << 6, "chan": chan}


def line_of(set_index, tag, slice_bit=0):
    return (tag << 12) | (set_index << 1) | slice_bit


def set_of(line):
    return (line >> 1) & (SETS - 1)


def tag_of(line):
    return line >> 12


def line_data(line, version):
    """Four 128-bit beats that name their line, version and beat."""
    return tuple((line << 40) | (version << 8) | beat for beat in range(4))


class FilterModel:
    """Snoop filter slice: 2,048 sets of 16 ways with a recency list per set."""

    def __init__(self):
        self.sets = {}
        self.order = {}
        self.degraded = {}

    def ways(self, set_index):
        if set_index not in self.sets:
            self.sets[set_index] = [
                {"tag": 0, "presence": 0, "owner_unique": 0, "poison": 0} for _ in range(WAYS)
            ]
            self.order[set_index] = list(range(WAYS))
        return self.sets[set_index]

    @staticmethod
    def valid(entry):
        # Owner-unique with no presence bit is a clean line that no cache holds
        return entry["presence"] != 0 or entry["poison"] != 0 or entry["owner_unique"] != 0

    def find(self, line):
        ways = self.ways(set_of(line))
        for way, entry in enumerate(ways):
            if self.valid(entry) and entry["tag"] == tag_of(line):
                return way, entry
        return None, None

    def lookup(self, line, lock_mask, trk):
        set_index = set_of(line)
        ways = self.ways(set_index)
        rsp = {"trk": trk}
        if set_index in self.degraded:
            rsp.update(degraded=1, lost_poison=self.degraded[set_index])
        way, entry = self.find(line)
        if way is not None:
            rsp.update(hit=1, hit_way=way, hit_entry=ENTRY.pack(**entry))
        free = [w for w in range(WAYS) if not self.valid(ways[w]) and not lock_mask >> w & 1]
        if free:
            rsp.update(free_valid=1, free_way=free[0])
        else:
            choices = [w for w in self.order[set_index]
                       if not lock_mask >> w & 1 and not ways[w]["poison"]]
            if choices:
                rsp.update(victim_valid=1, victim_way=choices[0],
                           victim_entry=ENTRY.pack(**ways[choices[0]]))
            else:
                rsp.update(no_way=1)
        return rsp

    def lose(self, line, lost_poison=0):
        """Drop the entry of a line as an uncorrectable error does, and mark its set degraded."""
        way, _ = self.find(line)
        if way is not None:
            self.ways(set_of(line))[way] = {"tag": 0, "presence": 0, "owner_unique": 0, "poison": 0}
        self.degraded[set_of(line)] = lost_poison

    def update(self, set_index, way, entry, touch):
        self.ways(set_index)[way] = dict(entry)
        if touch:
            self.order[set_index].remove(way)
            self.order[set_index].append(way)

    def place(self, line, way, presence, owner_unique=0, poison=0):
        self.ways(set_of(line))[way] = {
            "tag": tag_of(line), "presence": presence, "owner_unique": owner_unique,
            "poison": poison,
        }


class MonitorModel:
    """Exclusive monitors of one slice: four per port, each with an ID and a line."""

    PER_PORT = 4

    def __init__(self):
        # Each port lists its monitors, oldest set first
        self.entries = [[] for _ in range(NUM_PORTS)]

    def set(self, port, ident, line):
        """Reuse the same ID and line, else take a free monitor, else replace the one set longest ago."""
        entries = self.entries[port]
        if (ident, line) in entries:
            entries.remove((ident, line))
        elif len(entries) == self.PER_PORT:
            entries.pop(0)
        entries.append((ident, line))

    def check(self, port, ident, line):
        return (ident, line) in self.entries[port]

    def clear(self, line):
        for entries in self.entries:
            entries[:] = [entry for entry in entries if entry[1] != line]


class History:
    """Every value a line has held, with the cycle it became the latest."""

    def __init__(self):
        self.values = {}

    def start(self, line, value):
        self.values.setdefault(line, [(0, value)])

    def store(self, line, cycle, value):
        self.values[line].append((cycle, value))

    def insert(self, line, cycle, value):
        """Enter a value that became the latest at an earlier cycle."""
        history = self.values[line]
        index = len(history)
        while index > 1 and history[index - 1][0] > cycle:
            index -= 1
        history.insert(index, (cycle, value))

    def latest(self, line):
        return self.values[line][-1][1]

    def allowed(self, line, first, last):
        """Values that were the latest at some cycle in [first, last]."""
        history = self.values[line]
        allowed = []
        for i, (since, value) in enumerate(history):
            until = history[i + 1][0] if i + 1 < len(history) else None
            if since <= last and (until is None or until > first):
                allowed.append(value)
        return allowed
