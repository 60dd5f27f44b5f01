# =============================================================================
# cmp_scripts.py
# Enumeration, MMIO and DMA scripts and their comparison
# =============================================================================

import random

from .cmp_hosts import (
    BAR32, BAR64, BAR_SIZE, BUSES, HOST_BUFFER, MSI_ADDRESS, MSI_VECTORS, NON_POSTED_KINDS, SWITCH_BUSES,
    TREE_BUSES, TREE_PORT,
)

CAP_PCIE = 0x10
CAP_MSI = 0x05
MSI_NUMBER = 1
BUFFER_SPAN = 0x1000

# Device Control: MPS 128 B, MRRS 512 B, so that device reads need split completions
DEVICE_CONTROL_MPS_MASK = 0x7 << 5
DEVICE_CONTROL_MRRS_MASK = 0x7 << 12
DEVICE_CONTROL_MRRS_512 = 0x2 << 12


def word(data):
    return int.from_bytes(data, "little")


def msi_data_base(port):
    return port * (MSI_VECTORS // 2)


# =============================================================================
# Scripts
# =============================================================================
async def enumerate_port(host, port):
    bus = BUSES[port][0]
    results = {}

    async def read(offset, length):
        value = await host.config_read(port, bus, offset, length)
        results[f"cfg {offset:#05x}/{length}"] = value
        return word(value)

    async def write(offset, value, length):
        await host.config_write(port, bus, offset, value.to_bytes(length, "little"))

    # Identity and header
    await read(0x00, 4)
    await read(0x0E, 1)
    await read(0x08, 4)
    await read(0x04, 2)

    # BAR sizing, then assignment of the 32-bit and the 64-bit memory BAR
    sizes = []
    for index in range(6):
        offset = 0x10 + 4 * index
        original = await read(offset, 4)
        await write(offset, 0xFFFFFFFF, 4)
        sizes.append(await read(offset, 4))
        await write(offset, original, 4)
    plan = {False: BAR32[port], True: BAR64[port]}
    index = 0
    while index < 6:
        value = sizes[index]
        wide = (value & 0x7) == 0x4
        if value == 0 or value & 1 or (wide and index == 5):
            index += 1
            continue
        mask = value & ~0xF
        if wide:
            mask |= sizes[index + 1] << 32
        span = 1 << 64 if wide else 1 << 32
        results[f"bar{index} size"] = (span - mask) % span
        base = plan.pop(wide, None)
        if base is not None:
            await write(0x10 + 4 * index, base & 0xFFFFFFFF, 4)
            if wide:
                await write(0x14 + 4 * index, base >> 32, 4)
        index += 2 if wide else 1
    results["unassigned BARs"] = sorted(plan)
    for index in range(6):
        await read(0x10 + 4 * index, 4)

    # Capability list
    pointer = await read(0x34, 1)
    found = {}
    for _ in range(8):
        if not pointer:
            break
        header = await read(pointer, 4)
        found[header & 0xFF] = pointer
        pointer = (header >> 8) & 0xFC
    results["capabilities"] = sorted(found.items())

    # Device control, MSI and command
    if CAP_PCIE in found:
        control = found[CAP_PCIE] + 8
        value = await read(control, 2)
        value = (value & ~(DEVICE_CONTROL_MPS_MASK | DEVICE_CONTROL_MRRS_MASK)) | DEVICE_CONTROL_MRRS_512
        await write(control, value, 2)
        await read(control, 2)
    if CAP_MSI in found:
        msi = found[CAP_MSI]
        await write(msi + 4, MSI_ADDRESS, 4)
        await write(msi + 8, msi_data_base(port), 2)
        await write(msi + 2, 0x0001 | (2 << 4), 2)
        for offset in (0, 4, 8):
            await read(msi + offset, 4)
    await write(0x04, 0x0006, 2)
    await read(0x04, 2)
    return results


async def mmio_port(host, port, seed):
    rng = random.Random(seed * 7 + port)
    results = {}
    bar0, bar2 = BAR32[port], BAR64[port]
    writes = [(bar0 + 0x100, 256), (bar0 + 0x203, 6), (bar2 + 0x40, 64), (bar0 + 0x400, 8), (bar0 + 0x3F6, 4),
              (bar2 + 0x1000, 128)]
    for address, length in writes:
        await host.mem_write(port, address, bytes(rng.getrandbits(8) for _ in range(length)))
    reads = [(bar0 + 0x100, 256), (bar0 + 0x203, 6), (bar2 + 0x40, 64), (bar0 + 0x140, 200), (bar0 + 0x3F6, 4),
             (bar2 + 0x1000, 128), (bar0 + 0x400, 8), (bar0 + 0x800, 16)]
    for address, length in reads:
        results[f"read {address:#x}/{length}"] = await host.mem_read(port, address, length)
    return results


async def dma_port(host, port, seed, check):
    rng = random.Random(seed * 13 + port)
    endpoint = host.endpoints[port]
    buffer = HOST_BUFFER + 0x4000 * port
    results = {}
    image = bytearray(rng.getrandbits(8) for _ in range(BUFFER_SPAN))
    host.host_memory_write(buffer, image)

    # Device writes, then reads of the same bytes
    for offset, length in ((0x40, 300), (0x803, 5), (0x200, 128)):
        data = bytes(rng.getrandbits(8) for _ in range(length))
        await endpoint.mem_write(buffer + offset, data)
        image[offset:offset + length] = data
    for offset, length in ((0x000, 512), (0x040, 448), (0x108, 24), (0x800, 8)):
        data = await endpoint.mem_read(buffer + offset, length)
        results[f"device read {offset:#x}/{length}"] = bytes(data)
        check.equal(bytes(data).hex(), bytes(image[offset:offset + length]).hex(),
                    f"{host.name} port {port} device read {offset:#x}/{length} against the written image")

    # Interrupt after the writes, then host memory
    await endpoint.msi_cap.issue_msi_interrupt(MSI_NUMBER)
    results["msi"] = await host.next_msi(port)
    await host.settle()
    memory = host.host_memory_read(buffer, BUFFER_SPAN)
    results["host memory"] = memory
    check.expect(memory == bytes(image), f"{host.name} port {port} host memory against the written image")
    check.equal(results["msi"], (MSI_ADDRESS, msi_data_base(port) | MSI_NUMBER), f"{host.name} port {port} MSI")
    return results


async def enumerate_tree(host):
    """Enumeration of the switch tree: bus numbers, bridge windows, BARs and command registers.

    Every read is kept in order, so a value read twice is compared twice.
    """
    results = {}
    command = 0x0006

    async def read(bus, device, offset, length):
        value = await host.config_read(TREE_PORT, bus, offset, length, device=device)
        results[f"{len(results):03d} {bus:02x}:{device:02x}.0 {offset:#05x}/{length}"] = value
        return word(value)

    async def write(bus, device, offset, value, length):
        await host.config_write(TREE_PORT, bus, offset, value.to_bytes(length, "little"), device=device)

    async def identify(bus, device):
        if await read(bus, device, 0x00, 4) & 0xFFFF == 0xFFFF:
            return None
        await read(bus, device, 0x08, 4)
        return await read(bus, device, 0x0E, 1) & 0x7F

    async def size_bars(bus, device, count):
        sizes = []
        for index in range(count):
            offset = 0x10 + 4 * index
            original = await read(bus, device, offset, 4)
            await write(bus, device, offset, 0xFFFFFFFF, 4)
            sizes.append(await read(bus, device, offset, 4))
            await write(bus, device, offset, original, 4)
        return sizes

    async def capabilities(bus, device):
        pointer = await read(bus, device, 0x34, 1)
        found = []
        for _ in range(8):
            if not pointer:
                break
            header = await read(bus, device, pointer, 4)
            found.append((header & 0xFF, pointer))
            pointer = (header >> 8) & 0xFC
        return found

    async def bridge_windows(bus, device, memory, prefetchable, span):
        memory_last = memory + span - 1
        prefetchable_last = prefetchable + span - 1
        await write(bus, device, 0x20, (memory >> 16) & 0xFFF0 | memory_last & 0xFFF00000, 4)
        await write(bus, device, 0x24, (prefetchable >> 16) & 0xFFF0 | prefetchable_last & 0xFFF00000, 4)
        await write(bus, device, 0x28, prefetchable >> 32, 4)
        await write(bus, device, 0x2C, prefetchable_last >> 32, 4)
        for offset in (0x20, 0x24, 0x28, 0x2C):
            await read(bus, device, offset, 4)

    # Upstream port of the switch, Type 0
    upstream_bus = TREE_BUSES[0]
    primary, secondary, subordinate = SWITCH_BUSES
    results["upstream header"] = await identify(upstream_bus, 0)
    results["upstream BAR sizes"] = await size_bars(upstream_bus, 0, 2)
    results["upstream capabilities"] = await capabilities(upstream_bus, 0)
    await write(upstream_bus, 0, 0x18, primary | secondary << 8 | subordinate << 16, 4)
    await read(upstream_bus, 0, 0x18, 4)

    # Downstream ports on the switch's secondary bus, Type 1
    bridges = []
    next_bus = secondary + 1
    for device in range(4):
        header = await identify(secondary, device)
        results[f"bus {secondary} device {device} header"] = header
        if header != 1:
            continue
        results[f"bus {secondary} device {device} BAR sizes"] = await size_bars(secondary, device, 2)
        await write(secondary, device, 0x18, secondary | next_bus << 8 | next_bus << 16, 4)
        await read(secondary, device, 0x18, 4)
        bridges.append((device, next_bus))
        next_bus += 1

    # Endpoint below each downstream port, Type 1 converted by the port
    for index, (device, bus) in enumerate(bridges):
        results[f"bus {bus} header"] = await identify(bus, 0)
        sizes = await size_bars(bus, 0, 6)
        results[f"bus {bus} BAR sizes"] = sizes
        results[f"bus {bus} capabilities"] = await capabilities(bus, 0)
        if (sizes[0] & 0x7) == 0 and sizes[0]:
            await write(bus, 0, 0x10, BAR32[index], 4)
        if (sizes[1] & 0x7) == 0x4:
            await write(bus, 0, 0x14, BAR64[index] & 0xFFFFFFFF, 4)
            await write(bus, 0, 0x18, BAR64[index] >> 32, 4)
        for bar in range(6):
            await read(bus, 0, 0x10 + 4 * bar, 4)
        await write(bus, 0, 0x04, command, 2)
        await read(bus, 0, 0x04, 2)
        await bridge_windows(secondary, device, BAR32[index], BAR64[index], BAR_SIZE)
        await write(secondary, device, 0x04, command, 2)
        await read(secondary, device, 0x04, 2)

        # A second device number on the endpoint's bus
        results[f"bus {bus} device 1 header"] = await identify(bus, 1)
        await write(bus, 1, 0x04, command, 2)

    await bridge_windows(upstream_bus, 0, BAR32[0], BAR64[0], 2 * BAR_SIZE)
    await write(upstream_bus, 0, 0x04, command, 2)
    await read(upstream_bus, 0, 0x04, 2)

    # A bus inside the port's range beyond the switch, and buses outside it
    for bus in (subordinate + 1, TREE_BUSES[1] + 1, 0x20):
        results[f"bus {bus} header"] = await identify(bus, 0)
        await write(bus, 0, 0x04, command, 2)
        await read(bus, 0, 0x04, 2)
    return results


# =============================================================================
# Normalization and comparison
# =============================================================================
# The fields below are left out of the comparison, each for the reason given.
# Nothing else is normalized, so every other difference fails.
NORMALIZATIONS = (
    ("tag of non-posted requests sent to the endpoint, and its copy in the endpoint's completions",
     "the specification leaves MRd, CfgRd and CfgWr tag values free (TLPs sent by the block)"),
    ("requester ID of requests sent to the endpoint, and its copy in the endpoint's completions",
     "the block sends the root port ID of its REQ_ID register, the library root complex 00:00.0"),
    ("completer ID of completions sent to the endpoint",
     "the block uses its port's REQ_ID, the library root complex 00:00.0"),
    ("payload bytes whose byte enable is clear",
     "only the enabled bytes of a request carry data; the specification gives the enables, not the others"),
    ("order between the two ports",
     "requests to different ports are independent; each endpoint's sequence is compared on its own"),
)


def _masked(data, enables):
    return bytes(byte if enabled else 0 for byte, enabled in zip(data, enables))


def normalize_received(record):
    out = dict(record)
    if record["kind"] in {kind.name for kind in NON_POSTED_KINDS}:
        out["tag"] = None
    if "address" in record:
        out["requester_id"] = None
    else:
        out["completer_id"] = None
    out["data"] = _masked(record["data"], record["enables"])
    return out


def normalize_sent(record, downstream_non_posted):
    out = dict(record)
    if "status" in record:
        out["requester_id"] = None
        if downstream_non_posted:
            out["tag"] = None
    out["data"] = _masked(record["data"], record["enables"])
    return out


def normalized_streams(recorder):
    received = [normalize_received(record) for record in recorder.received]
    # Every completion the endpoint sends answers a request of the root complex
    sent = [normalize_sent(record, True) for record in recorder.sent]
    return received, sent


def describe(record):
    shown = {key: value for key, value in record.items() if key not in ("data", "enables") and value is not None}
    text = ", ".join(f"{key}={value:#x}" if isinstance(value, int) and not isinstance(value, bool)
                     else f"{key}={value}" for key, value in shown.items())
    if record.get("data"):
        text += f", data={record['data'][:16].hex()}{'...' if len(record['data']) > 16 else ''}"
    return text


def compare_streams(check, what, block, library):
    if len(block) != len(library):
        check.expect(False, f"{what}: {len(block)} TLPs through the block, {len(library)} through the library")
    shown = 0
    for index, (seen, expected) in enumerate(zip(block, library)):
        if seen != expected:
            fields = sorted(key for key in set(seen) | set(expected) if seen.get(key) != expected.get(key))
            check.expect(False, f"{what} TLP {index} differs in {', '.join(fields)}: block [{describe(seen)}] "
                                f"library [{describe(expected)}]")
            shown += 1
            if shown >= 6:
                break
        else:
            check.count += 1
    if len(block) != len(library):
        longer, name = (block, "block") if len(block) > len(library) else (library, "library")
        for record in longer[min(len(block), len(library)):][:4]:
            check.expect(False, f"{what}: extra TLP through the {name}: [{describe(record)}]")


def compare_results(check, what, block, library):
    for key in sorted(set(block) | set(library), key=str):
        seen, expected = block.get(key), library.get(key)
        if isinstance(seen, bytes) and isinstance(expected, bytes) and seen != expected and len(seen) == len(expected):
            offset = next(index for index in range(len(seen)) if seen[index] != expected[index])
            check.expect(False, f"{what} {key}: byte {offset:#x} is {seen[offset]:#04x} through the block, "
                                f"{expected[offset]:#04x} through the library")
        else:
            check.equal(seen, expected, f"{what} {key} (block against library)")

