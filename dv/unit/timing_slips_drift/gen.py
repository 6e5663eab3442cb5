# ---------------------------------------------------------------------------
# gen.py  Slip sweep at 13 dB and 2.7 Gb/s with a drift error
# ---------------------------------------------------------------------------

import subprocess
import sys
from pathlib import Path

LOOP_GEN = Path(__file__).resolve().parent.parent / "timing_loop" / "gen.py"

subprocess.run([sys.executable, str(LOOP_GEN), sys.argv[1], "--slip-sweep=13,60,33,2.7,0.0,4000,7.5e-4"],
               check=True)
