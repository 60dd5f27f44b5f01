# =============================================================================
# targets.py
# Read latency and streaming DMA figures
# =============================================================================

import cocotb

from tb.common import metric, now
from tb.device import SplitCompleter
from tb.env import BAR_SIZE, SYSTEM_MEMORY, Env
from tb.tlp import make_mwr

SEEDS = {"read_latency": [1, 2, 3], "streaming_dma": [1]}

AR_TARGET = 6
RLAST_TARGET = 4
STREAM_TARGET = 94.0
STREAM_TLPS = 240
STREAM_BYTES = 256


@cocotb.test()
async def read_latency(dut):
    """Reads to an idle port: AR to first TX header beat and last completion beat to RLAST."""
    env = Env(dut)
    env.measure_latency = True
    for link in env.links:
        link.responder = SplitCompleter(link, env.rng, rcb=64, mps=128, random_split=False)
    await env.start()
    board = env.scoreboard
    for _ in range(60):
        port = env.rng.randrange(2)
        window = env.rng.randrange(2)
        beats = env.rng.choice((1, 1, 2, 2, 2, 4, 8, 16, 32))
        offset = env.rng.randrange(0, BAR_SIZE - 0x1000, 8)
        if beats <= 2:
            offset = (offset & ~0xF) + env.rng.choice((0, 8)) * (beats == 1)
        data = bytes(env.rng.getrandbits(8) for _ in range(8 * beats))
        env.fill_bar(port, env.pcie_address(port, window, offset), data)
        result = await env.host.read(env.host_address(port, window, offset), 8 * beats, arid=env.rng.randrange(16))
        env.checker.equal(bytes(result.data), data, f"read of {beats} beats on port {port}")
        await env.cycles(env.rng.randint(5, 30))
    env.checker.equal(len(board.ar_latency), 60, "reads measured for AR to TX header")
    env.checker.expect(len(board.rlast_latency) > 0, "reads measured for last completion beat to RLAST")
    if board.ar_latency:
        env.log.info("AR to first TX header beat: max %d cycles", max(board.ar_latency))
        env.checker.expect(max(board.ar_latency) <= AR_TARGET,
                           f"AR to first TX header beat {max(board.ar_latency)} cycles, target {AR_TARGET}")
    if board.rlast_latency:
        env.log.info("last completion beat to RLAST: max %d cycles", max(board.rlast_latency))
        env.checker.expect(max(board.rlast_latency) <= RLAST_TARGET,
                           f"last completion beat to RLAST {max(board.rlast_latency)} cycles, target {RLAST_TARGET}")
    await env.finish()


@cocotb.test()
async def streaming_dma(dut):
    """Both ports send 256-byte MemWr at the line rate under 40-cycle write responses."""
    env = Env(dut)
    env.memory.b_delay = (40, 40)
    await env.start(ctrl=0x5)
    accepted = [[], []]
    for port, link in enumerate(env.links):
        link.rx_listeners.append(lambda item, port=port: accepted[port].append(item.eop_cycle))
        for index in range(STREAM_TLPS):
            address = SYSTEM_MEMORY + port * 0x80000 + index * STREAM_BYTES
            data = bytes(env.rng.getrandbits(8) for _ in range(STREAM_BYTES))
            link.send(make_mwr(address, data, env.device_id(port)))
    await env.cycles(300)
    start_beats = [link.rx_accepted_beats for link in env.links]
    start = now()
    await env.cycles(2000)
    window = now() - start
    beats = [link.rx_accepted_beats - first for link, first in zip(env.links, start_beats)]
    beat_cost = (12 + STREAM_BYTES + 8) / (STREAM_BYTES // 16)
    allowed = window * 12.5 / beat_cost
    for port in range(2):
        ratio = 100.0 * beats[port] / allowed
        env.log.info("port %d accepted %d of %.1f line-rate beats: %.1f %% (credit stalls %d, ready low %d)",
                     port, beats[port], allowed, ratio, env.links[port].credit_stalls, env.links[port].ready_stalls)
        metric(f"rx_accept_ratio_port{port}", round(ratio, 1), "%", kind="min")
        env.checker.expect(env.links[port].rx_queue, f"port {port} link model ran dry inside the window")
        env.checker.expect(ratio >= STREAM_TARGET, f"port {port} accepted {ratio:.1f} % of line-rate beats")
    await env.finish()
