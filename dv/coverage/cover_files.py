#!/usr/bin/env python3
"""Print the cover files (rtl/chk/<module>_cover.sv) of the modules a file list builds."""

import glob
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cov_report import expand_file_list  # noqa: E402

root = os.path.realpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
stems = {os.path.splitext(os.path.basename(name))[0] for name in expand_file_list(sys.argv[1])}
for cover in sorted(glob.glob(os.path.join(root, "rtl", "chk", "*_cover.sv"))):
    if os.path.basename(cover)[: -len("_cover.sv")] in stems:
        print(cover)
