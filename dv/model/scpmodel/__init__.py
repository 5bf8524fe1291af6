from . import asm, isa
from .memory import SparseMemory
from .model import ELEN, VLEN, VLENB, Response, Trap, VectorModel, requantize

__all__ = [
    "ELEN",
    "VLEN",
    "VLENB",
    "Response",
    "SparseMemory",
    "Trap",
    "VectorModel",
    "asm",
    "isa",
    "requantize",
]
