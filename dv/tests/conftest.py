"""Put the shared testbench packages on the import path."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for path in (DV / "lib", DV):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# Folders of dv/tests, longest cases first
FOLDER_ORDER = ("quad", "top", "unit", "model")


def pytest_collection_modifyitems(items):
    """Start the four-rank and top-level cases first.

    Idle workers take cases from the end of a busy worker's queue, so a long
    case collected last would start last and keep one worker running alone.
    """
    tests = Path(__file__).resolve().parent

    def place(item):
        folder = Path(item.path).resolve().relative_to(tests).parts[0]
        return FOLDER_ORDER.index(folder) if folder in FOLDER_ORDER else len(FOLDER_ORDER)

    items.sort(key=place)
