# =============================================================================
# regs.py : register names and fields used by the top-level tests
# =============================================================================

# Offsets, reset values and fields come from the register map of the model, so
# the tests name registers and never spell an offset.
from dv.model.config import REG, RESET, STAGED_MASK  # noqa: F401
from dv.model.top import (  # noqa: F401
    CTRL_COMMIT,
    CTRL_ENABLE,
    CTRL_RING_SETUP,
    CTRL_SOFT_RESET,
    IRQ_FATAL,
    OKAY,
    SLVERR,
    STAGE_ACQ,
    STAGE_EGO,
    STAGE_PASS1,
    STAGE_PASS2,
    STATUS_FATAL,
    STATUS_RING_READY,
)

IRQ_ALL = 0x3F
