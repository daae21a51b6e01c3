"""Register map of the interface specification."""

ID = 0x0000
VERSION = 0x0004
STATUS = 0x0008
WDOG_CTRL = 0x0010
WDOG_RD0 = 0x0014
WDOG_RD1 = 0x0018
WDOG_OUT = 0x001C
ECC_INJECT = 0x0020
IRQ_SUMMARY = 0x0024
TD_BASE_LO = 0x0040
TD_BASE_HI = 0x0044
TD_LAST_ROW = 0x0048
TD_CFG = 0x004C
TD_COMMIT = 0x0050
TD_VALID_LO = 0x0058
TD_VALID_HI = 0x005C
ELOG_COUNT = 0x0080
ELOG_OVERFLOW = 0x0084
ELOG_POP = 0x0088
ELOG_HEAD0 = 0x0090
ELOG_HEAD1 = 0x0094
ELOG_HEAD2 = 0x0098
ELOG_HEAD3 = 0x009C


def err_count(reason):
    return 0x0100 + 4 * reason


def ecc_single(ram):
    return 0x0180 + 8 * ram


def ecc_double(ram):
    return 0x0184 + 8 * ram


def cache_hit(queue):
    return 0x0200 + 8 * queue


def cache_miss(queue):
    return 0x0204 + 8 * queue


# Queue registers, at 0x1000 + 0x40 x q
RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_SIZE = 0x08
RING_TAIL = 0x0C
RING_HEAD = 0x10
CPL_BASE_LO = 0x14
CPL_BASE_HI = 0x18
CPL_SIZE = 0x1C
CPL_HEAD = 0x20
CPL_TAIL = 0x24
WEIGHT = 0x28
QCTRL = 0x2C
QSTATUS = 0x30
IRQ_EN = 0x34
IRQ_STATUS = 0x38
CACHE_WAYS = 0x3C
CACHE_WAYS_ALL = 0xFF

QCTRL_ENABLE = 1 << 0
QCTRL_PAUSE = 1 << 1
QCTRL_ABORT = 1 << 2
QCTRL_RESET = 1 << 3

QSTATUS_ENABLED = 1 << 0
QSTATUS_PAUSED = 1 << 1
QSTATUS_RESETTING = 1 << 2
QSTATUS_BUSY = 1 << 3


def queue_reg(queue, offset):
    return 0x1000 + 0x40 * queue + offset


# Reset values of the readable registers
RESET_VALUES = {
    ID: 0x4E48534C,
    VERSION: 0x00010200,
    WDOG_CTRL: 4096,
    WDOG_RD0: 4096,
    WDOG_RD1: 4096,
    WDOG_OUT: 4096,
    ECC_INJECT: 0,
    IRQ_SUMMARY: 0,
    TD_BASE_LO: 0,
    TD_BASE_HI: 0,
    TD_LAST_ROW: 0,
    TD_CFG: 0,
    TD_VALID_LO: 0,
    TD_VALID_HI: 0,
    ELOG_COUNT: 0,
    ELOG_OVERFLOW: 0,
}

QUEUE_RESET_VALUES = {
    RING_BASE_LO: 0, RING_BASE_HI: 0, RING_SIZE: 0, RING_TAIL: 0, RING_HEAD: 0, CPL_BASE_LO: 0, CPL_BASE_HI: 0,
    CPL_SIZE: 0, CPL_HEAD: 0, CPL_TAIL: 0, WEIGHT: 1, QCTRL: 0, QSTATUS: 0, IRQ_EN: 0, IRQ_STATUS: 0,
    CACHE_WAYS: CACHE_WAYS_ALL,
}
