"""Transaction-level reference model of Murdo-COE."""

from .engine import CoeModel, Expect, ModelAmbiguity
from .loader import ImageLoader, LoadContext, LoadError, Schedule
from .operations import NotModelled, OperationEngines
from .reduce import Reducer
from .resolver import execute_run

__all__ = [
    "CoeModel",
    "Expect",
    "ImageLoader",
    "LoadContext",
    "LoadError",
    "ModelAmbiguity",
    "NotModelled",
    "OperationEngines",
    "Reducer",
    "Schedule",
    "execute_run",
]
