# =============================================================================
# test_sched_corners.py
# Scheduler stall and relaxed ordering corner cases
# =============================================================================

import os
from pathlib import Path

import cocotb

from test_sched import (
    BUILD, CPL, NP, NPH, P, PH, POWER_UP_SEED, REPO, Bench, classify, make_cpl, make_mwr, make_np, sources,
)

# Ticks a 16-bit stall counter needs to come round to a small limit again
COUNTER_WRAP = 1 << 16


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def held_on_tx_raises_stall(dut):
    """An MRd held on TX with credits but no TX ready raises one stall after the timeout."""
    tb = Bench(dut, 91)
    rng = tb.rng
    tb.inf = [1] * 6
    tb.cto_us = 3
    await tb.start()
    tb.tick_period = 8
    tb.ready_prob = 0.0

    tb.np_src.append(make_np(rng, 6, 0xA000))
    ok = await tb.run_until(lambda: int(dut.tx_valid.value), 20)
    assert ok, "MRd never presented on TX"
    presented = tb.cycle
    assert classify(int(dut.tx_hdr.value)) == NP

    # Five timeout periods with the request never accepted
    await tb.run(5 * 4 * 8)
    tb.check()
    assert int(dut.tx_valid.value) and not tb.model.sent and not tb.txnp, "MRd should still be held"
    assert len(tb.stall_cycles) == 1, (
        f"MRd held on TX for {tb.cycle - presented} cycles ({(tb.cycle - presented) // 8} ticks, "
        f"timeout 3 ticks) raised {len(tb.stall_cycles)} stall pulses")
    waited = tb.stall_cycles[0] - presented
    assert 3 * 8 <= waited <= 5 * 8, waited


@cocotb.test()
async def stall_after_timeout_lowered(dut):
    """A head that has waited past a newly lowered timeout stalls within a tick or two."""
    tb = Bench(dut, 92)
    rng = tb.rng
    tb.inf = [1, 1, 0, 1, 1, 1]
    tb.limits = [0] * 6
    tb.cto_us = 1000
    await tb.start()
    tb.tick_period = 1

    tb.np_src.append(make_np(rng, 7, 0xB000))
    ok = await tb.run_until(lambda: not tb.np_src, 10)
    assert ok
    await tb.run(50)
    assert not tb.stall_cycles, tb.stall_cycles

    # Software lowers the timeout below the time already waited
    tb.cto_us = 3
    lowered = tb.cycle
    await tb.run(100)
    if not tb.stall_cycles:
        await tb.run_until(lambda: tb.stall_cycles, COUNTER_WRAP + 100)
    fired = tb.stall_cycles[0] - lowered if tb.stall_cycles else None
    assert fired is not None and fired <= 3, (
        f"head waited 50 ticks, timeout lowered to 3 ticks, stall {fired} ticks after the write")

    tb.limits[NPH] = 1
    ok = await tb.run_until(tb.drained, 20)
    tb.check()
    assert ok


@cocotb.test()
async def relaxed_enable_after_formed(dut):
    """RO_EN set while an RO completion waits behind a posted write does not let it pass."""
    tb = Bench(dut, 93)
    rng = tb.rng
    tb.inf = [0, 1, 1, 1, 1, 1]
    tb.limits = [0] * 6
    tb.ro_en = 0
    await tb.start()
    tb.p_src.append(make_mwr(rng, 0xC000, 8))
    await tb.run(20)
    tb.cpl_src.append(make_cpl(rng, 3, 4, ro=True))
    await tb.run(20)
    assert not tb.model.sent, "nothing may go while the posted write lacks credits"

    # The mode write comes after the completion was formed and presented
    tb.ro_en = 1
    await tb.run(20)
    early = [k for _, k, _ in tb.model.sent]
    tb.limits[PH] = 1
    ok = await tb.run_until(tb.drained, 100)
    kinds = [k for _, k, _ in tb.model.sent]
    assert ok, "traffic did not drain"
    assert kinds == [P, CPL], f"sent {kinds}, {early} before the posted write had credits"
    tb.check()


@cocotb.test()
async def posted_queue_full(dut):
    """A posted queue held by PH credits fills to 16 TLPs, or to 64 lines, then drains in order."""
    for seed, (count, dws, queued) in enumerate(((20, 1, 16), (6, 64, 4)), start=94):
        tb = Bench(dut, seed)
        rng = tb.rng
        tb.inf = [0, 1, 1, 1, 1, 1]
        tb.limits = [0] * 6
        await tb.start(clock=(seed == 94))
        for i in range(count):
            tb.p_src.append(make_mwr(rng, 0xD000 + 0x100 * i, dws))
        await tb.run(count * 20)
        entered = count - len(tb.p_src)
        assert entered == queued, f"{entered} of {count} TLPs of {dws} DW taken with no PH credit"
        assert not int(dut.p_ready.value), "posted queue still ready when full"
        assert not tb.model.sent

        tb.limits[PH] = count
        ok = await tb.run_until(tb.drained, count * 100)
        tb.check()
        assert ok, f"{len(tb.p_src)} TLPs left at the source"
        assert [k for _, k, _ in tb.model.sent] == [P] * count


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
def test_sched_corners():
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="snd_ds_sched_tb",
        build_dir=BUILD / "sim",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint",
                    "-Wno-style", "-O2"],
        always=False,
    )
    runner.test(
        hdl_toplevel="snd_ds_sched_tb",
        test_module="test_sched_corners",
        test_dir=Path(__file__).parent,
        build_dir=BUILD / "sim",
        results_xml=str(BUILD / "results_corners.xml"),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{POWER_UP_SEED}"],
    )


if __name__ == "__main__":
    os.chdir(REPO)
    test_sched_corners()
