# Sparse memory image in 32-byte beats

import numpy as np

BEAT = 32


def pattern_beat(address):
    """Fill pattern of an area that the engine must not write."""
    base = (address >> 5) * 0x9E3779B1
    return bytes(((base >> (8 * (i % 4))) ^ (0xA5 + 29 * i)) & 0xFF for i in range(BEAT))


class Memory:
    def __init__(self):
        self.beats = {}

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            beat = (address + offset) & ~(BEAT - 1)
            start = (address + offset) - beat
            take = min(BEAT - start, len(data) - offset)
            current = bytearray(self.beats.get(beat, bytes(BEAT)))
            current[start:start + take] = data[offset:offset + take]
            self.beats[beat] = bytes(current)
            offset += take

    def read(self, address, length):
        out = bytearray()
        while len(out) < length:
            beat = (address + len(out)) & ~(BEAT - 1)
            start = (address + len(out)) - beat
            take = min(BEAT - start, length - len(out))
            out += self.beats.get(beat, bytes(BEAT))[start:start + take]
        return bytes(out)

    def words(self, address, count):
        return np.frombuffer(self.read(address, 4 * count), dtype="<u4").astype(np.int64)

    def fill_pattern(self, low, high):
        for beat in range(low & ~(BEAT - 1), high, BEAT):
            self.beats[beat] = pattern_beat(beat)

    def save(self, path, title=None):
        with open(path, "w") as out:
            if title:
                out.write(f"# {title}\n")
            for beat in sorted(self.beats):
                out.write(f"{beat:010x} {self.beats[beat][::-1].hex()}\n")

    @classmethod
    def load(cls, path):
        memory = cls()
        with open(path) as source:
            for number, line in enumerate(source, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = line.split()
                if len(fields) != 2 or len(fields[1]) != 64:
                    raise ValueError(f"{path}:{number}: bad memory line")
                address = int(fields[0], 16)
                if address % BEAT:
                    raise ValueError(f"{path}:{number}: unaligned beat address")
                memory.beats[address] = bytes.fromhex(fields[1])[::-1]
        return memory
