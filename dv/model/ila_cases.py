#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ila_model import cases, overlap_cases  # noqa: E402
from ila_model.__main__ import main  # noqa: E402

cases.CASES.update(overlap_cases.CASES)

if __name__ == "__main__":
    sys.exit(main())
