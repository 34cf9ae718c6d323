"""Transaction-level reference model of Murdo-COE."""

from .engine import CoeModel, Expect, ModelAmbiguity
from .interrupts import InterruptCoalescing
from .loader import ImageLoader, LoadContext, LoadError, Schedule
from .operations import NotModelled, OperationEngines, OperationError
from .reduce import Reducer
from .resolver import execute_run
from .ring import CompletionRing

__all__ = [
    "CoeModel",
    "CompletionRing",
    "Expect",
    "ImageLoader",
    "InterruptCoalescing",
    "LoadContext",
    "LoadError",
    "ModelAmbiguity",
    "NotModelled",
    "OperationEngines",
    "OperationError",
    "Reducer",
    "Schedule",
    "execute_run",
]
