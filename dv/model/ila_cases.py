#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ila_model.__main__ import main  # noqa: E402

if __name__ == "__main__":
    sys.exit(main())
