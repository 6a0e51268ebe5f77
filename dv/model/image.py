"""Sparse byte-addressed memory images and their beat files."""

import numpy as np

BEAT = 32


class Image:
    def __init__(self):
        self.beats = {}

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            addr = address + offset
            beat = addr - addr % BEAT
            start = addr - beat
            take = min(BEAT - start, len(data) - offset)
            content, mask = self.beats.get(beat, (bytearray(BEAT), 0))
            for j in range(take):
                if mask >> (start + j) & 1:
                    raise ValueError(f"overlapping write at {addr + j:#x}")
            content[start:start + take] = data[offset:offset + take]
            mask |= ((1 << take) - 1) << start
            self.beats[beat] = (content, mask)
            offset += take

    def write_i16(self, address, values):
        self.write(address, np.asarray(values, dtype="<i2").tobytes())

    def read(self, address, length):
        out = bytearray(length)
        for j in range(length):
            addr = address + j
            beat = addr - addr % BEAT
            if beat in self.beats:
                out[j] = self.beats[beat][0][addr - beat]
        return bytes(out)

    def lines(self, with_mask):
        for beat in sorted(self.beats):
            content, mask = self.beats[beat]
            data = int.from_bytes(bytes(content), "little")
            if with_mask:
                yield f"{beat:016x} {mask:08x} {data:064x}"
            else:
                yield f"{beat:016x} {data:064x}"

    def save(self, path, with_mask=False):
        with open(path, "w") as handle:
            for line in self.lines(with_mask):
                handle.write(line + "\n")
