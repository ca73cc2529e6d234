import sys
from pathlib import Path

import pytest

MODEL_DIR = Path(__file__).resolve().parents[1]
REPO_DIR = MODEL_DIR.parents[1]
sys.path.insert(0, str(MODEL_DIR))


@pytest.fixture
def build_dir(request):
    """Output folder for one test under build/model."""
    path = REPO_DIR / "build" / "model" / request.node.name.replace("[", "_").replace("]", "")
    path.mkdir(parents=True, exist_ok=True)
    return path
