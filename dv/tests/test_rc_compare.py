# =============================================================================
# test_rc_compare.py
# Same scripts through the block and the library root complex
# =============================================================================

import cocotb
from cocotb.triggers import with_timeout

from .cmp_hosts import BlockHost, BlockTreeHost, LibraryHost, LibraryTreeHost
from .cmp_scripts import (
    NORMALIZATIONS, compare_results, compare_streams, dma_port, enumerate_port, enumerate_tree, mmio_port,
    normalized_streams,
)
from .err_support import run_seed

SEEDS = {"compare_with_library_rc": [1, 2], "compare_switch_with_library_rc": [1]}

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


@cocotb.test()
async def compare_switch_with_library_rc(dut):
    """Enumeration of a switch and its endpoints, Type 0 and Type 1, through both root complexes."""
    block = BlockTreeHost(dut)
    check = block.env.checker
    for name, reason in NORMALIZATIONS:
        block.env.log.info("normalized: %s (%s)", name, reason)

    await block.start()
    block_results = await with_timeout(cocotb.start_soon(enumerate_tree(block)), SCRIPT_TIMEOUT_US, "us")
    await block.env.quiesce()

    library = LibraryTreeHost()
    await library.start()
    library_results = await with_timeout(cocotb.start_soon(enumerate_tree(library)), SCRIPT_TIMEOUT_US, "us")

    names = [name for name, _ in block.tree.all_recorders()]
    for name, block_recorder, library_recorder in zip(names, block.recorders, library.recorders):
        block_received, block_sent = normalized_streams(block_recorder)
        library_received, library_sent = normalized_streams(library_recorder)
        type1 = sum(record["kind"] in ("CFG_READ_1", "CFG_WRITE_1") for record in library_received)
        block.env.log.info("%s: %d and %d TLPs received, %d and %d sent (block, library), %d Type 1", name,
                           len(block_received), len(library_received), len(block_sent), len(library_sent), type1)
        check.expect(len(library_received) > 40, f"{name}: library run delivered {len(library_received)} TLPs")
        check.expect(name != "link" or type1 > 80, f"{name}: library run delivered {type1} Type 1 requests")
        compare_streams(check, f"{name}, received", block_received, library_received)
        compare_streams(check, f"{name}, sent", block_sent, library_sent)
    compare_results(check, "switch tree", block_results, library_results)
    await block.finish()
