# =============================================================================
# registers.py
# Register reset values, access and link bring-up
# =============================================================================

import cocotb

from model import config as cfg
from tb.env import Env


@cocotb.test()
async def register_reset_and_access(dut):
    env = Env(dut)
    await env.reset()
    check = env.checker

    # Reset values
    check.equal(await env.read_reg(cfg.ID), cfg.ID_VALUE, "ID")
    for address in range(0, 0x1000, 4):
        expected = env.model.regs.expected_read(address)
        if expected is not None:
            check.equal(await env.read_reg(address), expected, f"reset value at {address:#05x}")

    # Write and read back through the model's field masks
    for address in range(0, 0x300, 4):
        if env.model.regs.expected_read(address) is None:
            continue
        pattern = env.rng.getrandbits(32)
        await env.write_reg(address, pattern)
        check.equal(await env.read_reg(address), env.model.regs.expected_read(address), f"readback at {address:#05x}")

    # Byte strobes and clamping
    port_ctrl = cfg.port_base(0) + cfg.CTRL
    await env.write_reg(port_ctrl, 0)
    await env.regs.apb.write(port_ctrl, 0xFFFFFFFF, strb=0x1)
    env.model.regs.write(port_ctrl, 0xFFFFFFFF, 0x1)
    check.equal(await env.read_reg(port_ctrl), env.model.regs.expected_read(port_ctrl), "CTRL byte strobe")
    for value in (0, 49, 50, 50000, 50001, 0xFFFF):
        await env.write_reg(cfg.port_base(1) + cfg.CTO, value)
        check.equal(await env.read_reg(cfg.port_base(1) + cfg.CTO), min(max(value, 50), 50000), f"CTO clamp of {value}")

    # Unmapped addresses answer PSLVERR
    for address in (0x01C, 0x0FC, 0x038 + 0x100, 0x7FC, 0xFFC):
        if not env.model.regs.mapped(address):
            await env.regs.read(address, error_expected=True)
            check.count += 1
    check.final(minimum_checks=20)


@cocotb.test()
async def link_bring_up(dut):
    env = Env(dut)
    check = env.checker
    dut.rst_n.value = 0
    await env.cycles(4)
    for port in range(2):
        check.equal(int(getattr(dut, f"pcie{port}_link_disable").value), 1, f"port {port} link_disable in reset")
        check.equal(int(getattr(dut, f"pcie{port}_rx_ready").value), 0, f"port {port} RX ready in reset")
    await env.reset()
    for port in range(2):
        check.equal(await env.port_state(port), 0, f"port {port} state after reset")
        adv = [int(getattr(dut, f"pcie{port}_fc_{name}_adv").value) for name in ("ph", "pd", "nph", "npd", "cplh", "cpld")]
        check.equal(adv, [16, 128, 32, 8, 0, 0], f"port {port} advertised credits")
    await env.program()
    await env.wait_normal()
    for port in range(2):
        status = await env.read_reg(cfg.port_base(port) + cfg.STATUS)
        check.equal(status & 0x3, 1, f"port {port} STATUS link up, not contained")
        check.equal((status >> 2) & 3, 1, f"port {port} STATUS state NORMAL")
        alloc = [int(getattr(dut, f"pcie{port}_fc_{name}_alloc").value) for name in ("ph", "pd", "nph", "npd")]
        check.equal(alloc, [16, 128, 32, 8], f"port {port} credits allocated at start")
    check.final()
