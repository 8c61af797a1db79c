#!/usr/bin/env python3
"""Long runs share the top-level bench's checks."""

import runpy
import sys
from pathlib import Path

sys.argv[0] = str(Path(__file__).resolve().parent.parent / "tlm_top" / "check.py")
runpy.run_path(sys.argv[0], run_name="__main__")
