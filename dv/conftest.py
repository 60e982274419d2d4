"""pytest set-up shared by every test under dv/: the harness module hce_sim is importable."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
