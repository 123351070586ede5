"""Packed structs and arrays of the unit ports."""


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


def pack_array(width, items):
    word = 0
    for i, item in enumerate(items):
        word |= item << (i * width)
    return word


def field(word, width, index):
    return (word >> (index * width)) & ((1 << width) - 1)


def bit(value, index):
    return (value >> index) & 1
