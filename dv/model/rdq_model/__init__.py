# =============================================================================
# __init__.py : Rochava-DFPU transaction-level reference model
# =============================================================================
from .errors import Deferred, Spoil, Trap, check_error, parity_error
from .model import Model, Op, Report

__all__ = ["Model", "Op", "Report", "Deferred", "Spoil", "Trap", "check_error",
           "parity_error"]
