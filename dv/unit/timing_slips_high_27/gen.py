# ---------------------------------------------------------------------------
# gen.py  Slip sweep at 12 dB and 2.7 Gb/s, offsets of 0.2 %
# ---------------------------------------------------------------------------

import subprocess
import sys
from pathlib import Path

LOOP_GEN = Path(__file__).resolve().parent.parent / "timing_loop" / "gen.py"

subprocess.run([sys.executable, str(LOOP_GEN), sys.argv[1], "--slip-sweep=12,50,32,2.7,0.002,4000"],
               check=True)
