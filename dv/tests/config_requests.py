# =============================================================================
# config_requests.py
# ECAM configuration requests and local answers
# =============================================================================

import cocotb
from cocotbext.axi.constants import AxiBurstType

from tb.env import ECAM_HOST, Env

SEEDS = {"ecam_type0_type1_local": [1], "ecam_crs": [2]}

OKAY, SLVERR, DECERR = 0, 2, 3


def ecam(bus, device, function, register):
    return ECAM_HOST | (bus << 20) | (device << 15) | (function << 12) | (register << 2)


@cocotb.test()
async def ecam_type0_type1_local(dut):
    env = Env(dut)
    env.host.backpressure(ar=0.2, r=0.2, aw=0.2, w=0.2, b=0.2)
    await env.start()
    check = env.checker
    host = env.host
    endpoints = env.endpoints

    # Type 0 to device 0 of each secondary bus
    for port, bus in ((0, 1), (1, 2)):
        result = await host.read(ecam(bus, 0, 0, 0), 4, arid=port, size=2)
        expected = endpoints[port].vendor_id | (endpoints[port].device_id << 16)
        check.equal(int.from_bytes(result.data, "little"), expected, f"port {port} vendor and device ID")
        check.equal(int(result.resp), OKAY, f"port {port} CfgRd0 response")

        # BAR0 write then read back, one byte lane at a time
        await host.write(ecam(bus, 0, 0, 4), (0x12345000).to_bytes(4, "little"), awid=2, size=2)
        for byte in range(4):
            result = await host.read(ecam(bus, 0, 0, 4) + byte, 1, arid=3, size=0)
            value = (0x12345000 & endpoints[port].bar_mask[0]) | (endpoints[port].bar[0] & 0xF)
            check.equal(result.data[0], (value >> (8 * byte)) & 0xFF, f"port {port} BAR0 byte {byte}")
        await host.write(ecam(bus, 0, 0, 4), (0x80000000 if port == 0 else 0x90000000).to_bytes(4, "little"),
                         awid=2, size=2)

    # Type 1 below port 1 answered UR by the device: all-ones read, OKAY write
    result = await host.read(ecam(3, 0, 0, 0), 4, arid=4, size=2)
    check.equal(bytes(result.data), b"\xFF" * 4, "Type 1 read answered UR")
    check.equal(int(result.resp), OKAY, "Type 1 read response")
    response = await host.write(ecam(3, 0, 0, 1), b"\x00\x00\x00\x00", awid=4, size=2)
    check.equal(int(response.resp), OKAY, "Type 1 write answered UR")

    # Not routed: bus 0, device 1 on a secondary bus, bus above every range
    sent = [len(link.tx_log) for link in env.links]
    for address in (ecam(0, 0, 0, 0), ecam(1, 1, 0, 0), ecam(9, 0, 0, 0), ecam(2, 3, 1, 0x10)):
        result = await host.read(address, 4, arid=5, size=2)
        check.equal((bytes(result.data), int(result.resp)), (b"\xFF" * 4, OKAY), f"unrouted read {address:#x}")
        response = await host.write(address, b"\x01\x02\x03\x04", awid=5, size=2)
        check.equal(int(response.resp), OKAY, f"unrouted write {address:#x}")
    check.equal([len(link.tx_log) for link in env.links], sent, "TLPs sent for unrouted configuration requests")

    # Malformed ECAM accesses and misses
    result = await host.read(ecam(1, 0, 0, 0), 8, arid=6, size=3)
    check.equal(int(result.resp), SLVERR, "ECAM read of 8 bytes")
    result = await host.read(ecam(1, 0, 0, 0), 8, arid=6, size=2)
    check.equal(int(result.resp), SLVERR, "ECAM read of two beats")
    response = await host.write(ecam(1, 0, 0, 0), bytes(8), awid=6, size=3)
    check.equal(int(response.resp), SLVERR, "ECAM write of 8 bytes")
    result = await host.read(0x03_0000_0000, 16, arid=7)
    check.equal(int(result.resp), DECERR, "read outside every window")
    response = await host.write(0x03_0000_0000, bytes(16), awid=7)
    check.equal(int(response.resp), DECERR, "write outside every window")
    result = await host.read(env.host_address(0, 0, 0), 16, arid=8, burst=AxiBurstType.FIXED)
    check.equal(int(result.resp), SLVERR, "FIXED burst read")
    check.equal([len(link.tx_log) for link in env.links], sent, "TLPs sent for local answers")
    await env.finish()


@cocotb.test()
async def ecam_crs(dut):
    """CRS answers: visible 0001h for Vendor ID reads, retries for the rest."""
    env = Env(dut)
    await env.start()
    check = env.checker
    link = env.links[0]
    control = 0x100 + 0x00

    # Visibility on: Vendor ID read returns 0001h at once
    await env.write_reg(control, 0x4 | (1 << 6))
    link.crs_remaining = 1
    result = await env.host.read(ecam(1, 0, 0, 0), 4, arid=1, size=2)
    check.equal(int.from_bytes(result.data, "little"), 0xFFFF0001, "CRS visible Vendor ID read")

    # Visibility on, other register: retried until the device answers
    link.crs_remaining = 2
    result = await env.host.read(ecam(1, 0, 0, 2), 4, arid=1, size=2)
    check.equal(int(result.resp), OKAY, "CRS retried read response")

    # Visibility off: retried past CRS_RETRY, then UR
    await env.write_reg(control, 0x4)
    await env.write_reg(0x100 + 0x10, 2)
    link.crs_remaining = 5
    result = await env.host.read(ecam(1, 0, 0, 0), 4, arid=2, size=2)
    check.equal(bytes(result.data), b"\xFF" * 4, "CRS beyond retry count reads all-ones")
    link.crs_remaining = 5
    response = await env.host.write(ecam(1, 0, 0, 15), b"\x0B\x00\x00\x00", awid=3, size=2)
    check.equal(int(response.resp), OKAY, "CRS beyond retry count write")
    link.crs_remaining = 0
    await env.finish()
