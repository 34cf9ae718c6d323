"""Put the shared testbench packages on the import path."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for path in (DV / "lib", DV):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
