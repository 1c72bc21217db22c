# =============================================================================
# __init__.py : Rochava-DFPU transaction-level reference model
# =============================================================================
from .model import Model, Op, Report

__all__ = ["Model", "Op", "Report"]
