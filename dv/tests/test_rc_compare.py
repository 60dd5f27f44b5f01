# =============================================================================
# test_rc_compare.py
# Same scripts through the block and the library root complex
# =============================================================================

import cocotb
from cocotb.triggers import with_timeout

from .cmp_hosts import BlockHost, LibraryHost
from .cmp_scripts import (
    NORMALIZATIONS, compare_results, compare_streams, dma_port, enumerate_port, mmio_port, normalized_streams,
)
from .err_support import run_seed

SEEDS = {"compare_with_library_rc": [1, 2]}

SCRIPT_TIMEOUT_US = 400


async def run_scripts(host, seed, check):
    """Both ports at once; each port runs enumeration, MMIO and DMA in turn."""

    async def one_port(port):
        results = {}
        results.update(await enumerate_port(host, port))
        results.update(await mmio_port(host, port, seed))
        results.update(await dma_port(host, port, seed, check))
        return results

    tasks = [cocotb.start_soon(one_port(port)) for port in range(2)]
    results = []
    for task in tasks:
        results.append(await with_timeout(task, SCRIPT_TIMEOUT_US, "us"))
    await host.settle()
    return results


@cocotb.test()
async def compare_with_library_rc(dut):
    seed = run_seed()
    block = BlockHost(dut)
    check = block.env.checker
    for name, reason in NORMALIZATIONS:
        block.env.log.info("normalized: %s (%s)", name, reason)

    # Back end (a), the block with its scoreboard and reference model
    await block.start()
    block_results = await run_scripts(block, seed, check)
    await block.env.quiesce()

    # Back end (b), the library root complex with the same endpoint model
    library = LibraryHost()
    await library.start()
    library_results = await run_scripts(library, seed, check)

    for port in range(2):
        block_received, block_sent = normalized_streams(block.recorders[port])
        library_received, library_sent = normalized_streams(library.recorders[port])
        check.expect(len(library_received) > 40, f"port {port}: library run delivered {len(library_received)} TLPs")
        compare_streams(check, f"port {port} received by the endpoint", block_received, library_received)
        compare_streams(check, f"port {port} sent by the endpoint", block_sent, library_sent)
        compare_results(check, f"port {port}", block_results[port], library_results[port])
    await block.finish()
