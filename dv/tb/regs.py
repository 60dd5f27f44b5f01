# =============================================================================
# regs.py
# Register map and APB access
# =============================================================================

from cocotbext.apb import ApbBus, ApbMaster

# Global registers
ECAM = 0x004
DB_BASE_LO = 0x008
DB_BASE_HI = 0x00C
DB_LIMIT_LO = 0x010
DB_LIMIT_HI = 0x014

# Port block offsets
PORT_STRIDE = 0x100
CTRL = 0x00
BUS = 0x04
REQ_ID = 0x08
CTO = 0x0C
CRS_RETRY = 0x10
STATUS = 0x14
LINK_CTRL = 0x18
ERR_STATUS = 0x1C
ERR_MASK = 0x20
LOG_CTRL = 0x24
LOG_HDR = 0x28
WINDOW_BASE = 0x40
WINDOW_STRIDE = 0x20
WIN_CTRL = 0x00
WIN_BASE_LO = 0x04
WIN_BASE_HI = 0x08
WIN_LIMIT_LO = 0x0C
WIN_LIMIT_HI = 0x10
WIN_OFFSET_LO = 0x14
WIN_OFFSET_HI = 0x18

# STATUS fields
STATUS_LINK_UP = 1 << 0
STATUS_CONTAINED = 1 << 1
STATUS_IDLE = 1 << 4

# Error codes, also the ERR_STATUS bit numbers
ERR_MALFORMED = 0
ERR_RX_OVERFLOW = 1
ERR_LINK_DOWN = 2
ERR_MSG_FATAL = 3
ERR_TX_STALL = 4
ERR_HOST_STALL = 5
ERR_POISON = 6
ERR_CPL_TIMEOUT = 7
ERR_UNEXP_CPL = 8
ERR_UNSUP_REQ = 9
ERR_CPL_ABORT = 10
ERR_MEM_WRITE = 11
ERR_MSG_NONFATAL = 12
ERR_MSG_COR = 13


def port_reg(port, offset):
    return PORT_STRIDE * (port + 1) + offset


def window_reg(port, window, offset):
    return port_reg(port, WINDOW_BASE + WINDOW_STRIDE * window + offset)


class Registers:
    def __init__(self, dut, seed):
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, seednum=seed)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

    async def write(self, address, data, error_expected=False):
        await self.apb.write(address, data & 0xFFFFFFFF, error_expected=error_expected)

    async def read(self, address, error_expected=False):
        return int(await self.apb.read(address, error_expected=error_expected))
