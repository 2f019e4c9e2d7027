# =============================================================================
# __init__.py : top-level testbench components
# =============================================================================

from .env import FhcEnv
from .sections import Section, SectionMaker
from .checker import ModelChecker

__all__ = ["FhcEnv", "Section", "SectionMaker", "ModelChecker"]
