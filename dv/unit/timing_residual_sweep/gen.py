# ---------------------------------------------------------------------------
# gen.py  Residual phase sweep over seeds 101 to 124
# ---------------------------------------------------------------------------

import subprocess
import sys
from pathlib import Path

LOOP_GEN = Path(__file__).resolve().parent.parent / "timing_loop" / "gen.py"

subprocess.run([sys.executable, str(LOOP_GEN), sys.argv[1], "--sweep=101,24"], check=True)
