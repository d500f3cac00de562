"""Byte-addressed DRAM and scratchpad images."""

from dataclasses import dataclass

DRAM_ADDR_BITS = 40
SPM_ADDR_BITS = 21
SPM_SCALE_BASE = 0x100000
SPM_WORD_BYTES = 32

BUILDS = {
    "small": {"grid": 4, "elem_banks": 16, "elem_bytes": 256 << 10, "scale_bytes": 8 << 10, "axi_bytes": 32},
    "large": {"grid": 8, "elem_banks": 32, "elem_bytes": 1 << 20, "scale_bytes": 32 << 10, "axi_bytes": 64},
}

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


@dataclass
class Fault:
    lo: int
    hi: int
    resp: int
    reads: bool
    writes: bool


class Dram:
    """Sparse DRAM with per-byte contents, undefined-byte tracking and injected errors."""

    def __init__(self, beat_bytes=32):
        self.data = {}
        self.undefined = set()
        self.faults = []
        self.beat_bytes = beat_bytes

    def _addr(self, addr):
        return addr & ((1 << DRAM_ADDR_BITS) - 1)

    def read(self, addr, length):
        mask = (1 << DRAM_ADDR_BITS) - 1
        get = self.data.get
        return bytes(get((addr + i) & mask, 0) for i in range(length))

    def write(self, addr, payload):
        mask = (1 << DRAM_ADDR_BITS) - 1
        for offset, value in enumerate(payload):
            byte_addr = (addr + offset) & mask
            self.data[byte_addr] = value
            if self.undefined:
                self.undefined.discard(byte_addr)

    def is_undefined(self, addrs):
        return any(self._addr(a) in self.undefined for a in addrs)

    def mark_undefined(self, addrs):
        for a in addrs:
            self.undefined.add(self._addr(a))

    def read_word(self, addr, width):
        return int.from_bytes(self.read(addr, width), "little")

    def write_word(self, addr, value, width):
        self.write(addr, value.to_bytes(width, "little"))

    def add_fault(self, lo, hi, resp, direction="RW"):
        self.faults.append(Fault(lo, hi, resp, "R" in direction, "W" in direction))

    def responses(self, byte_addrs, write):
        """Error responses of the beats that cover the given bytes.

        A beat fails when any byte of its aligned beat range lies in a fault range.
        """
        found = set()
        beats = {self._addr(a) & ~(self.beat_bytes - 1) for a in byte_addrs}
        for beat in beats:
            for fault in self.faults:
                if (fault.writes if write else fault.reads) and fault.lo <= beat + self.beat_bytes - 1 and beat <= fault.hi:
                    found.add(fault.resp)
        return found


class Scratchpad:
    """Element store from 0x000000 and scale store from 0x100000; high address bits alias."""

    def __init__(self, build="small"):
        geometry = BUILDS[build]
        self.elem = bytearray(geometry["elem_bytes"])
        self.scale = bytearray(geometry["scale_bytes"])
        self.undefined = set()
        self._elem_mask = len(self.elem) - 1
        self._scale_mask = len(self.scale) - 1

    def locate(self, addr):
        addr &= (1 << SPM_ADDR_BITS) - 1
        if addr & SPM_SCALE_BASE:
            return self.scale, addr & self._scale_mask, SPM_SCALE_BASE | (addr & self._scale_mask)
        return self.elem, addr & self._elem_mask, addr & self._elem_mask

    def canonical(self, addr):
        addr &= (1 << SPM_ADDR_BITS) - 1
        if addr & SPM_SCALE_BASE:
            return SPM_SCALE_BASE | (addr & self._scale_mask)
        return addr & self._elem_mask

    def _run(self, addr, length):
        """(store, offset, canonical address) of a run of bytes that stays in one store without
        wrapping, or None."""
        store, offset, key = self.locate(addr)
        last_store, last_offset, _ = self.locate(addr + length - 1)
        if length and last_store is store and last_offset == offset + length - 1:
            return store, offset, key
        return None

    def read(self, addr, length):
        run = self._run(addr, length)
        if run:
            store, offset, _ = run
            return bytes(store[offset:offset + length])
        out = bytearray()
        for i in range(length):
            store, offset, _ = self.locate(addr + i)
            out.append(store[offset])
        return bytes(out)

    def write(self, addr, payload):
        if len(payload) == 1:
            store, offset, key = self.locate(addr)
            store[offset] = payload[0]
            self.undefined.discard(key)
            return
        run = self._run(addr, len(payload))
        if run:
            store, offset, key = run
            store[offset:offset + len(payload)] = payload
            if self.undefined:
                self.undefined.difference_update(range(key, key + len(payload)))
            return
        for i, value in enumerate(payload):
            store, offset, key = self.locate(addr + i)
            store[offset] = value
            self.undefined.discard(key)

    def read_byte(self, addr):
        addr &= (1 << SPM_ADDR_BITS) - 1
        if addr & SPM_SCALE_BASE:
            return self.scale[addr & self._scale_mask]
        return self.elem[addr & self._elem_mask]

    def write_byte(self, addr, value):
        self.write(addr, bytes([value]))

    def is_undefined(self, addrs):
        if not self.undefined:
            return False
        return any(self.canonical(a) in self.undefined for a in addrs)

    def mark_undefined(self, addrs):
        for a in addrs:
            self.undefined.add(self.canonical(a))
