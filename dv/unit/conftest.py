import sys
from pathlib import Path

# make regress puts dv/ on the path for mhn_tb, and a pytest run of the unit tests needs the same
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
