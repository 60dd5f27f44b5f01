# =============================================================================
# test_regs.py
# Register file against the software header over APB
# =============================================================================

import logging
import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
HEADER = ROOT / "sw" / "snd_rc_regs.h"
BUILD = ROOT / "build" / "regs"

# Figures of the register file that software does not see
TICK_CYCLES = 80
NUM_PORTS = 2
ERR_BITS = 14
SEED = 0x5A4E
# SND_UNIT_SEED replaces the seed of the random power-up state
POWER_UP_SEED = int(os.environ.get("SND_UNIT_SEED", str(SEED)), 0)


# =============================================================================
# Header
# =============================================================================
def parse_header(path):
    """Numeric #define lines of the header, SND_ prefix removed."""
    pattern = re.compile(r"^#define\s+SND_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
    values = {}
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


H = parse_header(HEADER)


def port_base(port):
    return H["PORT_FIRST"] + H["PORT_STRIDE"] * port


def win_base(port, window):
    return port_base(port) + H["WIN_FIRST"] + H["WIN_STRIDE"] * window


class Reg:
    def __init__(self, name, addr, access, reset, mask, port=None):
        self.name = name
        self.addr = addr
        self.access = access
        self.reset = reset
        self.mask = mask
        self.port = port

    def __repr__(self):
        return f"{self.name}@0x{self.addr:03x}"


# Access types as given by the register map
GLOBAL_REGS = [
    ("ID", "RO"),
    ("ECAM", "RW"),
    ("DB_BASE_LO", "RW"),
    ("DB_BASE_HI", "RW"),
    ("DB_LIMIT_LO", "RW"),
    ("DB_LIMIT_HI", "RW"),
    ("IRQ_STATUS", "RO"),
]
PORT_REGS = [
    ("CTRL", "RW"),
    ("BUS", "RW"),
    ("REQ_ID", "RW"),
    ("CTO", "CTO"),
    ("CRS_RETRY", "RW"),
    ("STATUS", "RO"),
    ("LINK_CTRL", "WO"),
    ("ERR_STATUS", "W1C"),
    ("ERR_MASK", "RW"),
    ("LOG_CTRL", "W1C"),
    ("LOG_HDR0", "RO"),
    ("LOG_HDR1", "RO"),
    ("LOG_HDR2", "RO"),
    ("LOG_HDR3", "RO"),
]
WIN_REGS = ["CTRL", "BASE_LO", "BASE_HI", "LIMIT_LO", "LIMIT_HI", "OFFSET_LO", "OFFSET_HI"]


def mask_of(prefix):
    return sum(v for k, v in H.items() if k.startswith(prefix + "_") and k.endswith("_MASK")) & 0xFFFFFFFF


def build_map():
    regs = []
    for name, access in GLOBAL_REGS:
        regs.append(Reg(name, H[name], access, H[name + "_RESET"], mask_of(name)))
    for port in range(NUM_PORTS):
        for name, access in PORT_REGS:
            key = "PORT_" + name
            if name == "REQ_ID":
                reset = H[f"PORT{port}_REQ_ID_RESET"]
            elif name.startswith("LOG_HDR"):
                reset = H["PORT_LOG_HDR_RESET"]
            else:
                reset = H[key + "_RESET"]
            mask = 0xFFFFFFFF if name.startswith("LOG_HDR") else mask_of(key)
            regs.append(Reg(f"P{port}_{name}", port_base(port) + H[key], access, reset, mask, port))
        for window in range(H["NUM_WINDOWS"]):
            for name in WIN_REGS:
                key = "WIN_" + name
                regs.append(
                    Reg(
                        f"P{port}_WIN{window}_{name}",
                        win_base(port, window) + H[key],
                        "RW",
                        H[key + "_RESET"],
                        mask_of(key),
                        port,
                    )
                )
    return regs


REGS = build_map()
BY_NAME = {reg.name: reg for reg in REGS}
MAPPED = {reg.addr for reg in REGS}


# =============================================================================
# Decoded modes (field order of port_cfg_t, glb_cfg_t and window_t, MSB first)
# =============================================================================
WINDOW_FIELDS = [("enable", 1), ("base", 28), ("limit", 28), ("offset", 52)]
PORT_FIELDS = [
    ("win1", 109),
    ("win0", 109),
    ("sec_bus", 8),
    ("sub_bus", 8),
    ("req_id", 16),
    ("mps", 1),
    ("mrrs", 2),
    ("rcb", 1),
    ("ro_en", 1),
    ("ido_en", 1),
    ("crs_vis", 1),
    ("crs_retry", 8),
    ("cto_us", 16),
    ("trigger", 2),
    ("resp_ones", 1),
]
GLB_FIELDS = [("ecam_enable", 1), ("ecam_base", 12), ("db_enable", 1), ("db_base", 28), ("db_limit", 28)]


def unpack(value, fields):
    out = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        out[name] = (value >> shift) & ((1 << width) - 1)
    return out


def port_cfg(dut, port):
    width = sum(w for _, w in PORT_FIELDS)
    value = (int(dut.cfg_port.value) >> (width * port)) & ((1 << width) - 1)
    cfg = unpack(value, PORT_FIELDS)
    for window in range(2):
        cfg[f"win{window}"] = unpack(cfg[f"win{window}"], WINDOW_FIELDS)
    return cfg


def glb_cfg(dut):
    return unpack(int(dut.cfg_glb.value), GLB_FIELDS)


def get_field(word, prefix, field):
    return (word & H[f"{prefix}_{field}_MASK"]) >> H[f"{prefix}_{field}_SHIFT"]


# =============================================================================
# Testbench
# =============================================================================
class Bench:
    def __init__(self, dut):
        self.dut = dut
        # rst_n and clk take their values before the first evaluation, so the
        # checker never samples the random power-up state at time zero.
        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        self.rng = random.Random(SEED)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        self.cycle = 0
        self.pulses = []
        self.ticks = []
        self.drive_status_idle()
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        cocotb.start_soon(self.monitor())

    def drive_status_idle(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.csr_state.value = 0
        dut.csr_link_up.value = 0
        dut.csr_err_status.value = 0
        dut.csr_log_valid.value = 0
        dut.csr_log_code.value = 0
        dut.csr_log_hdr.value = 0
        dut.csr_release_pending.value = 0
        dut.idle.value = 0
        dut.intx.value = 0

    async def monitor(self):
        """Samples mid-cycle and records every csr pulse and tick with its cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            clear = int(dut.csr_err_clear.value)
            log_clear = int(dut.csr_log_clear.value)
            release = int(dut.csr_release_port.value)
            for port in range(NUM_PORTS):
                err = (clear >> (ERR_BITS * port)) & ((1 << ERR_BITS) - 1)
                if err:
                    self.pulses.append((self.cycle, "err_clear", port, err))
                if (log_clear >> port) & 1:
                    self.pulses.append((self.cycle, "log_clear", port, 1))
                if (release >> port) & 1:
                    self.pulses.append((self.cycle, "release_port", port, 1))
            if int(dut.cfg_tick.value):
                self.ticks.append((self.cycle, int(dut.rst_n.value)))
            if int(dut.rst_n.value) == 0:
                assert int(dut.apb_pready.value) == 0, "PREADY high in reset"

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def prot(self):
        return self.rng.randrange(8)

    async def read(self, addr, error=False):
        return await self.apb.read(addr, prot=self.prot(), error_expected=error)

    async def write(self, addr, data, strb=0xF, error=False):
        await self.apb.write(addr, data, strb=strb, prot=self.prot(), error_expected=error)

    async def settle(self):
        """Moves past the edge that ends the last access phase."""
        await RisingEdge(self.dut.clk)
        await ReadOnly()

    def take_pulses(self):
        pulses, self.pulses = self.pulses, []
        return pulses


def strobe_merge(old, new, strb):
    out = 0
    for byte in range(4):
        src = new if (strb >> byte) & 1 else old
        out |= src & (0xFF << (8 * byte))
    return out


def clamp_cto(value):
    return min(max(value, H["PORT_CTO_MIN"]), H["PORT_CTO_MAX"])


def expected_write(reg, old, data, strb):
    merged = strobe_merge(old, data, strb) & reg.mask
    if reg.access == "CTO":
        return clamp_cto(merged)
    return merged


async def snapshot(bench):
    values = {}
    for reg in REGS:
        if reg.access in ("RW", "CTO"):
            values[reg.name] = await bench.read(reg.addr)
    return values


def check_cfg(dut, expected_words):
    """Compares cfg with the mode fields taken from the register words."""
    for port in range(NUM_PORTS):
        cfg = port_cfg(dut, port)
        ctrl = expected_words[f"P{port}_CTRL"]
        mrrs = get_field(ctrl, "PORT_CTRL", "MRRS")
        trigger = get_field(ctrl, "PORT_CTRL", "TRIGGER")
        want = {
            "mps": get_field(ctrl, "PORT_CTRL", "MPS"),
            "mrrs": H["MRRS_512"] if mrrs == 3 else mrrs,
            "rcb": get_field(ctrl, "PORT_CTRL", "RCB"),
            "ro_en": get_field(ctrl, "PORT_CTRL", "RO_EN"),
            "ido_en": get_field(ctrl, "PORT_CTRL", "IDO_EN"),
            "crs_vis": get_field(ctrl, "PORT_CTRL", "CRS_VIS"),
            "trigger": H["TRIGGER_OFF"] if trigger == 3 else trigger,
            "resp_ones": get_field(ctrl, "PORT_CTRL", "RESP_ONES"),
            "sec_bus": get_field(expected_words[f"P{port}_BUS"], "PORT_BUS", "SECONDARY"),
            "sub_bus": get_field(expected_words[f"P{port}_BUS"], "PORT_BUS", "SUBORDINATE"),
            "req_id": get_field(expected_words[f"P{port}_REQ_ID"], "PORT_REQ_ID", "ID"),
            "cto_us": get_field(expected_words[f"P{port}_CTO"], "PORT_CTO", "US"),
            "crs_retry": get_field(expected_words[f"P{port}_CRS_RETRY"], "PORT_CRS_RETRY", "COUNT"),
        }
        for name, value in want.items():
            assert cfg[name] == value, f"port {port} cfg.{name} = {cfg[name]:#x}, expected {value:#x}"
        err_mask = (int(dut.csr_err_mask.value) >> (ERR_BITS * port)) & ((1 << ERR_BITS) - 1)
        assert err_mask == expected_words[f"P{port}_ERR_MASK"], f"port {port} csr.err_mask"
        for window in range(2):
            words = {name: expected_words[f"P{port}_WIN{window}_{name}"] for name in WIN_REGS}
            want_win = {
                "enable": get_field(words["CTRL"], "WIN_CTRL", "ENABLE"),
                "base": (get_field(words["BASE_HI"], "WIN_BASE_HI", "ADDR") << 20)
                | get_field(words["BASE_LO"], "WIN_BASE_LO", "ADDR"),
                "limit": (get_field(words["LIMIT_HI"], "WIN_LIMIT_HI", "ADDR") << 20)
                | get_field(words["LIMIT_LO"], "WIN_LIMIT_LO", "ADDR"),
                "offset": (get_field(words["OFFSET_HI"], "WIN_OFFSET_HI", "ADDR") << 20)
                | get_field(words["OFFSET_LO"], "WIN_OFFSET_LO", "ADDR"),
            }
            for name, value in want_win.items():
                got = cfg[f"win{window}"][name]
                assert got == value, f"port {port} win{window}.{name} = {got:#x}, expected {value:#x}"
    glb = glb_cfg(dut)
    want_glb = {
        "ecam_enable": get_field(expected_words["ECAM"], "ECAM", "ENABLE"),
        "ecam_base": get_field(expected_words["ECAM"], "ECAM", "BASE"),
        "db_enable": get_field(expected_words["DB_BASE_LO"], "DB_BASE_LO", "ENABLE"),
        "db_base": (get_field(expected_words["DB_BASE_HI"], "DB_BASE_HI", "ADDR") << 20)
        | get_field(expected_words["DB_BASE_LO"], "DB_BASE_LO", "ADDR"),
        "db_limit": (get_field(expected_words["DB_LIMIT_HI"], "DB_LIMIT_HI", "ADDR") << 20)
        | get_field(expected_words["DB_LIMIT_LO"], "DB_LIMIT_LO", "ADDR"),
    }
    for name, value in want_glb.items():
        assert glb[name] == value, f"cfg.glb.{name} = {glb[name]:#x}, expected {value:#x}"


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value, and cfg carries the reset modes."""
    bench = Bench(dut)
    await bench.reset()
    words = {}
    for reg in REGS:
        value = await bench.read(reg.addr)
        assert value == reg.reset, f"{reg} reads {value:#010x}, reset {reg.reset:#010x}"
        words[reg.name] = value
    assert words["ID"] == 0x534E0100
    assert words["P0_CTO"] == 50000 and words["P1_CTO"] == 50000
    await bench.settle()
    check_cfg(dut, words)
    assert bench.take_pulses() == []


@cocotb.test()
async def rw_readback(dut):
    """Read-write bits take full and strobed writes, reserved bits read 0."""
    bench = Bench(dut)
    rng = bench.rng
    await bench.reset()
    words = {reg.name: reg.reset for reg in REGS if reg.access in ("RW", "CTO")}
    rw_regs = [reg for reg in REGS if reg.access in ("RW", "CTO")]
    for reg in rw_regs:
        for data in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A):
            await bench.write(reg.addr, data)
            expected = expected_write(reg, words[reg.name], data, 0xF)
            words[reg.name] = expected
            value = await bench.read(reg.addr)
            assert value == expected, f"{reg} wrote {data:#010x}, reads {value:#010x}, expected {expected:#010x}"
    for _ in range(400):
        reg = rng.choice(rw_regs)
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        await bench.write(reg.addr, data, strb)
        words[reg.name] = expected_write(reg, words[reg.name], data, strb)
        await bench.settle()
        check_cfg(dut, words)
        if rng.random() < 0.3:
            probe = rng.choice(rw_regs)
            value = await bench.read(probe.addr)
            assert value == words[probe.name], f"{probe} reads {value:#010x}, expected {words[probe.name]:#010x}"
    assert await snapshot(bench) == words
    assert bench.take_pulses() == [], "RW writes pulsed a csr strobe"


@cocotb.test()
async def cto_clamp(dut):
    """Timeout writes below the minimum or above the maximum are stored as the limit."""
    bench = Bench(dut)
    await bench.reset()
    for port in range(NUM_PORTS):
        addr = BY_NAME[f"P{port}_CTO"].addr
        for data, want in [
            (0, 50),
            (1, 50),
            (49, 50),
            (50, 50),
            (51, 51),
            (1000, 1000),
            (49999, 49999),
            (50000, 50000),
            (50001, 50000),
            (0xFFFF, 50000),
            (0xFFFF0031, 50),
            (0x12340000, 50),
        ]:
            await bench.write(addr, data)
            assert clamp_cto(data & 0xFFFF) == want
            await bench.settle()
            assert port_cfg(dut, port)["cto_us"] == want, f"cfg.cto_us after {data:#x}"
            assert await bench.read(addr) == want
        # Strobed bytes merge before the clamp
        await bench.write(addr, 0x0000C350)
        await bench.write(addr, 0x00000010, strb=0x1)
        assert await bench.read(addr) == 0xC310
        await bench.write(addr, 0x00000000, strb=0x2)
        assert await bench.read(addr) == 50
        await bench.write(addr, 0x0000FF00, strb=0x2)
        assert await bench.read(addr) == 50000
        await bench.write(addr, 0xFFFFFFFF, strb=0xC)
        assert await bench.read(addr) == 50000


@cocotb.test()
async def csr_pulses(dut):
    """W1C and release writes pulse csr for one cycle, with byte strobes honoured."""
    bench = Bench(dut)
    rng = bench.rng
    await bench.reset()
    bench.take_pulses()
    err_full = H["PORT_ERR_STATUS_BITS_MASK"]
    for port in range(NUM_PORTS):
        err_addr = BY_NAME[f"P{port}_ERR_STATUS"].addr
        log_addr = BY_NAME[f"P{port}_LOG_CTRL"].addr
        link_addr = BY_NAME[f"P{port}_LINK_CTRL"].addr

        cases = [(0xFFFFFFFF, 0xF), (0x00000001, 0xF), (0x00003FFF, 0x1), (0x00003FFF, 0x2), (0x00003FFF, 0xC)]
        cases += [(rng.getrandbits(32), rng.randrange(16)) for _ in range(20)]
        for data, strb in cases:
            await bench.write(err_addr, data, strb)
            await bench.settle()
            want = strobe_merge(0, data, strb) & err_full
            pulses = bench.take_pulses()
            if want:
                assert len(pulses) == 1, f"err_clear pulses {pulses} for {data:#x}/{strb:#x}"
                assert pulses[0][1:] == ("err_clear", port, want), f"{pulses} for {data:#x}/{strb:#x}"
            else:
                assert pulses == [], f"unexpected pulses {pulses}"

        for addr, kind in ((log_addr, "log_clear"), (link_addr, "release_port")):
            for data, strb, fires in [
                (0x1, 0xF, True),
                (0x1, 0x1, True),
                (0x0, 0xF, False),
                (0x1, 0xE, False),
                (0xFFFFFFFE, 0xF, False),
                (0xFFFFFFFF, 0x1, True),
            ]:
                await bench.write(addr, data, strb)
                await bench.settle()
                pulses = bench.take_pulses()
                if fires:
                    assert len(pulses) == 1 and pulses[0][1:] == (kind, port, 1), f"{kind}: {pulses}"
                else:
                    assert pulses == [], f"{kind} {data:#x}/{strb:#x}: {pulses}"
        assert await bench.read(link_addr) == 0

    # Pulses last exactly one cycle
    await bench.write(BY_NAME["P1_LINK_CTRL"].addr, 1)
    await bench.write(BY_NAME["P1_LINK_CTRL"].addr, 1)
    await bench.settle()
    cycles = [cycle for cycle, kind, _, _ in bench.take_pulses()]
    assert len(cycles) == 2 and cycles[1] - cycles[0] >= 2, f"release pulses at {cycles}"


@cocotb.test()
async def status_and_log(dut):
    """Read-only words follow the csr inputs, and writes to them are ignored."""
    bench = Bench(dut)
    rng = bench.rng
    await bench.reset()
    for _ in range(40):
        state = [rng.randrange(4) for _ in range(NUM_PORTS)]
        link_up = rng.getrandbits(NUM_PORTS)
        idle = rng.getrandbits(NUM_PORTS)
        pending = rng.getrandbits(NUM_PORTS)
        intx = [rng.getrandbits(4) for _ in range(NUM_PORTS)]
        err = [rng.getrandbits(ERR_BITS) for _ in range(NUM_PORTS)]
        log_valid = rng.getrandbits(NUM_PORTS)
        log_code = [rng.randrange(ERR_BITS) for _ in range(NUM_PORTS)]
        log_hdr = [rng.getrandbits(128) for _ in range(NUM_PORTS)]
        masks = [rng.getrandbits(ERR_BITS) if rng.random() < 0.7 else 0x3FFF for _ in range(NUM_PORTS)]

        dut.csr_state.value = state[0] | (state[1] << 2)
        dut.csr_link_up.value = link_up
        dut.idle.value = idle
        dut.csr_release_pending.value = pending
        dut.intx.value = intx[0] | (intx[1] << 4)
        dut.csr_err_status.value = err[0] | (err[1] << ERR_BITS)
        dut.csr_log_valid.value = log_valid
        dut.csr_log_code.value = log_code[0] | (log_code[1] << 4)
        dut.csr_log_hdr.value = log_hdr[0] | (log_hdr[1] << 128)
        for port in range(NUM_PORTS):
            await bench.write(BY_NAME[f"P{port}_ERR_MASK"].addr, masks[port])

        irq = 0
        for port in range(NUM_PORTS):
            status = (
                ((link_up >> port) & 1) << H["PORT_STATUS_LINK_UP_SHIFT"]
                | int(state[port] == H["STATE_CONTAINED"]) << H["PORT_STATUS_CONTAINED_SHIFT"]
                | state[port] << H["PORT_STATUS_STATE_SHIFT"]
                | ((idle >> port) & 1) << H["PORT_STATUS_IDLE_SHIFT"]
                | ((pending >> port) & 1) << H["PORT_STATUS_RELEASE_SHIFT"]
                | intx[port] << H["PORT_STATUS_INTX_SHIFT"]
            )
            log_ctrl = ((log_valid >> port) & 1) << H["PORT_LOG_CTRL_VALID_SHIFT"]
            log_ctrl |= log_code[port] << H["PORT_LOG_CTRL_CODE_SHIFT"]
            expect = {
                "STATUS": status,
                "ERR_STATUS": err[port],
                "LOG_CTRL": log_ctrl,
                "LOG_HDR0": log_hdr[port] & 0xFFFFFFFF,
                "LOG_HDR1": (log_hdr[port] >> 32) & 0xFFFFFFFF,
                "LOG_HDR2": (log_hdr[port] >> 64) & 0xFFFFFFFF,
                "LOG_HDR3": (log_hdr[port] >> 96) & 0xFFFFFFFF,
                "LINK_CTRL": 0,
            }
            for name, want in expect.items():
                value = await bench.read(BY_NAME[f"P{port}_{name}"].addr)
                assert value == want, f"P{port}_{name} reads {value:#010x}, expected {want:#010x}"
            if err[port] & ~masks[port] & 0x3FFF:
                irq |= 1 << port
        assert await bench.read(H["IRQ_STATUS"]) == irq

    # Writes to read-only registers change nothing and raise no error
    before = {reg.name: await bench.read(reg.addr) for reg in REGS if reg.access != "WO"}
    bench.take_pulses()
    for reg in REGS:
        if reg.access == "RO":
            await bench.write(reg.addr, 0xFFFFFFFF)
    after = {reg.name: await bench.read(reg.addr) for reg in REGS if reg.access != "WO"}
    assert before == after
    assert bench.take_pulses() == []


def unmapped_samples(rng):
    samples = set()
    # Holes in the global block, the port blocks and above the last port
    samples.update(range(0x01C, 0x100, 4))
    for port in range(NUM_PORTS):
        base = port_base(port)
        for offset in list(range(0x38, 0x40, 4)) + [0x5C, 0x7C] + list(range(0x80, 0x100, 4)):
            samples.add(base + offset)
    top = port_base(NUM_PORTS)
    samples.update([top, top + 4, 0x400, 0x800, 0xC00, 0xFFC])
    samples.update(rng.randrange(top, 0x1000) & ~3 for _ in range(48))
    # Unaligned byte addresses of mapped words
    samples.update([0x001, 0x002, 0x003, 0x101, 0x10E, 0x147, 0x242])
    return sorted(addr for addr in samples if addr not in MAPPED)


@cocotb.test()
async def unmapped_error(dut):
    """Every address off the map answers PSLVERR and a write there changes nothing."""
    bench = Bench(dut)
    rng = bench.rng
    await bench.reset()
    for reg in REGS:
        if reg.access in ("RW", "CTO"):
            await bench.write(reg.addr, rng.getrandbits(32))
    before = await snapshot(bench)
    bench.take_pulses()
    samples = unmapped_samples(rng)
    assert len(samples) > 100
    for addr in samples:
        await bench.read(addr, error=True)
        await bench.write(addr, 0xFFFFFFFF, error=True)
    assert await snapshot(bench) == before
    assert bench.take_pulses() == []
    for reg in REGS:
        await bench.read(reg.addr, error=False)


@cocotb.test()
async def reset_behaviour(dut):
    """PREADY stays low in reset, nothing is written, and the first cycle after it works."""
    bench = Bench(dut)
    await bench.reset()
    bus = BY_NAME["P0_BUS"]
    await bench.write(bus.addr, 0x1234)
    await bench.write(H["ECAM"], 0x80000ABC)

    # Access phase held through reset
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = bus.addr
    dut.apb_pwdata.value = 0x7777
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(8):
        await FallingEdge(dut.clk)
        assert int(dut.apb_pready.value) == 0, "PREADY high in reset"
        assert int(dut.apb_pslverr.value) == 0, "PSLVERR high in reset"
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0

    # Setup phase in the last reset cycle, access phase in the first cycle after it
    await FallingEdge(dut.clk)
    read_id = cocotb.start_soon(bench.apb.read(H["ID"]))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    assert await read_id == H["ID_RESET"]
    assert await bench.read(bus.addr) == bus.reset
    assert await bench.read(H["ECAM"]) == H["ECAM_RESET"]

    # Setup phase in the first cycle after reset
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    write_bus = cocotb.start_soon(bench.apb.write(bus.addr, 0x00004321))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await write_bus
    assert await bench.read(bus.addr) == 0x4321

    # Reset between accesses returns every register to its reset value
    for reg in REGS:
        if reg.access in ("RW", "CTO"):
            await bench.write(reg.addr, bench.rng.getrandbits(32))
    await bench.reset(3)
    for reg in REGS:
        if reg.access in ("RW", "CTO"):
            value = await bench.read(reg.addr)
            assert value == reg.reset, f"{reg} reads {value:#010x} after reset"


@cocotb.test()
async def tick_period(dut):
    """The 1 us tick is a one-cycle pulse every 80 cycles and restarts with reset."""
    bench = Bench(dut)
    await bench.reset()
    start = bench.cycle
    for _ in range(TICK_CYCLES * 6 + 5):
        await RisingEdge(dut.clk)
    ticks = [cycle for cycle, _ in bench.ticks if cycle > start]
    assert len(ticks) >= 6
    assert ticks[0] - start <= TICK_CYCLES, f"first tick {ticks[0] - start} cycles after reset"
    assert all(b - a == TICK_CYCLES for a, b in zip(ticks, ticks[1:])), f"tick cycles {ticks}"

    # Reset mid-period: no tick in reset, and the prescaler restarts
    for _ in range(TICK_CYCLES // 3):
        await RisingEdge(dut.clk)
    bench.ticks.clear()
    dut.rst_n.value = 0
    for _ in range(TICK_CYCLES * 2):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert all(rst for _, rst in bench.ticks) and not [t for t, rst in bench.ticks if not rst]
    in_reset = [cycle for cycle, _ in bench.ticks]
    assert len(in_reset) <= 1, f"ticks during reset {in_reset}"
    bench.ticks.clear()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    released = bench.cycle
    for _ in range(TICK_CYCLES * 3 + 2):
        await RisingEdge(dut.clk)
    ticks = [cycle for cycle, _ in bench.ticks]
    assert ticks[0] - released == TICK_CYCLES, f"first tick {ticks[0] - released} cycles after reset"
    assert all(b - a == TICK_CYCLES for a, b in zip(ticks, ticks[1:])), f"tick cycles {ticks}"


# =============================================================================
# Runner
# =============================================================================
def test_regs():
    from cocotb_tools.runner import get_runner

    sources = [
        ROOT / "rtl" / "pkg" / "snd_pkg.sv",
        ROOT / "rtl" / "if" / "snd_cfg_if.sv",
        ROOT / "rtl" / "if" / "snd_csr_if.sv",
        ROOT / "rtl" / "regs" / "snd_regs.sv",
        ROOT / "rtl" / "regs" / "snd_regs_chk.sv",
        HERE / "tb_regs.sv",
    ]
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    runner = get_runner(os.environ.get("SIM", "verilator"))
    runner.build(
        sources=sources,
        hdl_toplevel="tb_regs",
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    runner.test(
        hdl_toplevel="tb_regs",
        test_module="test_regs",
        build_dir=BUILD,
        test_dir=BUILD,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{POWER_UP_SEED}"],
    )


if __name__ == "__main__":
    test_regs()
