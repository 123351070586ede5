"""Reference model of one snoop filter slice."""

SETS = 2048
WAYS = 16
TAG_W = 22
ENTRY_W = 28
CODE_W = 35
HAMMING_W = 6
LRU_W = WAYS - 1
SIDE_DEGRADED = LRU_W
SIDE_POISON = LRU_W + 1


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


ENTRY = Packed(("tag", TAG_W), ("presence", 4), ("owner_unique", 1), ("poison", 1))
LKP_REQ = Packed(("trk", 6), ("line", 34), ("lock_mask", WAYS))
LKP_RSP = Packed(
    ("trk", 6),
    ("hit", 1),
    ("hit_way", 4),
    ("hit_entry", ENTRY_W),
    ("free_valid", 1),
    ("free_way", 4),
    ("victim_valid", 1),
    ("victim_way", 4),
    ("victim_entry", ENTRY_W),
    ("no_way", 1),
    ("stale", 1),
    ("degraded", 1),
    ("lost_poison", 1),
    ("ecc_corrected", 1),
    ("ecc_uncorrectable", 1),
)
UPD = Packed(("set", 11), ("way", 4), ("entry", ENTRY_W), ("touch", 1))


def line_of(set_index, tag, slice_bit=0):
    """Line address (address bits 39:6) of a set and tag."""
    return (tag << 12) | (set_index << 1) | slice_bit


def entry_valid(entry):
    return entry["presence"] != 0 or entry["poison"] != 0 or entry["owner_unique"] != 0


def mask_entry(data, quar):
    """Entry word as the filter sees it with the ports in quar quarantined."""
    entry = ENTRY.unpack(data)
    if entry["owner_unique"] and entry["presence"] & quar:
        entry["owner_unique"] = 0
        entry["poison"] = 1
    entry["presence"] &= ~quar & 0xF
    return ENTRY.pack(**entry)


# SECDED code: Hamming over codeword positions 1..34 with the check bits at the
# powers of two, plus an overall parity bit.
DATA_POSITIONS = [p for p in range(3, 64) if p & (p - 1)][:ENTRY_W]


def ecc_encode(entry_word):
    """Return the 39-bit way RAM word of a 28-bit packed entry."""
    check = 0
    for j in range(HAMMING_W):
        bit = 0
        for i, position in enumerate(DATA_POSITIONS):
            if position >> j & 1:
                bit ^= entry_word >> i & 1
        check |= bit << j
    overall = (bin(entry_word).count("1") + bin(check).count("1")) & 1
    check |= overall << HAMMING_W
    return entry_word | (check << ENTRY_W)


def ecc_decode(word):
    """Return (entry word, corrected, uncorrectable) of a way RAM word."""
    data = word & ((1 << ENTRY_W) - 1)
    code = word & ((1 << CODE_W) - 1)
    expect = ecc_encode(data) >> ENTRY_W
    syndrome = (expect ^ (word >> ENTRY_W)) & ((1 << HAMMING_W) - 1)
    parity = bin(code).count("1") & 1
    if syndrome == 0 and not parity:
        return data, False, False
    if not parity or syndrome > ENTRY_W + HAMMING_W:
        return data, False, True
    if syndrome in DATA_POSITIONS:
        data ^= 1 << DATA_POSITIONS.index(syndrome)
    return data, True, False


def plru_victim(tree, eligible):
    """Tree pseudo-LRU choice among eligible ways, or None."""
    if not eligible:
        return None

    def avail(node):
        if node >= LRU_W:
            return eligible >> (node - LRU_W) & 1
        return avail(2 * node + 1) or avail(2 * node + 2)

    node = 0
    while node < LRU_W:
        left, right = 2 * node + 1, 2 * node + 2
        if tree >> node & 1:
            node = right if avail(right) else left
        else:
            node = left if avail(left) else right
    return node - LRU_W


def plru_touch(tree, way):
    """Make a way most recently used."""
    node = LRU_W + way
    while node:
        parent = (node - 1) // 2
        if node == 2 * parent + 1:
            tree |= 1 << parent
        else:
            tree &= ~(1 << parent)
        node = parent
    return tree


class SliceModel:
    """Way words and side words of one slice after init."""

    def __init__(self):
        self.words = [[0] * SETS for _ in range(WAYS)]
        self.side = [0] * SETS

    def snapshot(self, set_index):
        return [self.words[w][set_index] for w in range(WAYS)], self.side[set_index]

    def write_entry(self, set_index, way, entry_word):
        self.words[way][set_index] = ecc_encode(entry_word)

    def write_poison_copy(self, set_index, way, entry_word):
        poison = ENTRY.unpack(entry_word)["poison"]
        side = self.side[set_index]
        self.side[set_index] = (side & ~(1 << (SIDE_POISON + way))) | (poison << (SIDE_POISON + way))

    def write_update(self, upd, quar=0):
        set_index, way = upd["set"], upd["way"]
        entry = mask_entry(upd["entry"], quar)
        self.write_entry(set_index, way, entry)
        self.write_poison_copy(set_index, way, entry)
        side = self.side[set_index]
        if upd["touch"]:
            lru = plru_touch(side & ((1 << LRU_W) - 1), way)
            side = (side & ~((1 << LRU_W) - 1)) | lru
        self.side[set_index] = side

    def set_degraded(self, set_index, value=1):
        side = self.side[set_index] & ~(1 << SIDE_DEGRADED)
        self.side[set_index] = side | (value << SIDE_DEGRADED)

    def any_degraded(self):
        return any(side >> SIDE_DEGRADED & 1 for side in self.side)


def expect_lookup(req, words, side, quar=0):
    """Response fields of a lookup from the words and side word it read.

    Entries are seen through the quarantine mask of the cycle the ways are chosen.
    Returns (fields, scrub, uncorrectable) where scrub is (way, entry word) of the
    lowest corrected way or None. Stale is left to the caller.
    """
    tag = req["line"] >> 12
    lock = req["lock_mask"]
    poison_copy = side >> SIDE_POISON
    lru = side & ((1 << LRU_W) - 1)
    degraded = side >> SIDE_DEGRADED & 1
    hits, free, eligible = [], [], 0
    corrected, uncorrectable = [], []
    entries = []
    raw = []
    for w in range(WAYS):
        data, corr, uncorr = ecc_decode(words[w])
        raw.append(data)
        data = mask_entry(data, quar)
        entry = ENTRY.unpack(data)
        entries.append(data)
        if corr:
            corrected.append(w)
        if uncorr:
            uncorrectable.append(w)
        live = entry_valid(entry) and not uncorr
        locked = lock >> w & 1
        copy = poison_copy >> w & 1
        if live and entry["tag"] == tag:
            hits.append(w)
        if not live and not locked and not copy:
            free.append(w)
        if live and not locked and not copy and not entry["poison"]:
            eligible |= 1 << w
    assert len(hits) <= 1, f"model holds one tag in several ways: {hits}"
    victim = plru_victim(lru, eligible)
    fields = {
        "trk": req["trk"],
        "hit": int(bool(hits)),
        "free_valid": int(bool(free)),
        "victim_valid": int(not free and victim is not None),
        "no_way": int(not free and victim is None),
        "degraded": int(degraded or bool(uncorrectable)),
        "lost_poison": int(any(poison_copy >> w & 1 for w in uncorrectable)),
        "ecc_corrected": int(bool(corrected)),
        "ecc_uncorrectable": int(bool(uncorrectable)),
    }
    if hits:
        fields["hit_way"] = hits[0]
        fields["hit_entry"] = entries[hits[0]]
    if free:
        fields["free_way"] = free[0]
    if fields["victim_valid"]:
        fields["victim_way"] = victim
        fields["victim_entry"] = entries[victim]
    scrub = (corrected[0], raw[corrected[0]]) if corrected else None
    return fields, scrub, bool(uncorrectable) and not degraded
