# ============================================================================
# conftest.py : import path for the model tests
# ============================================================================
import sys
from pathlib import Path

DV_DIR = Path(__file__).resolve().parents[2]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))
