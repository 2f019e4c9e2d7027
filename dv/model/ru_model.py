# =============================================================================
# ru_model.py : RU block reference model, downlink and uplink
# =============================================================================

from dataclasses import asdict

from .ru_dl_model import RuConfig, RuDownlink

# The uplink half is a module of its own. Without it the block has no whole
# model, so its absence stops the import with a plain message.
try:
    from .ru_ul_model import RuConfig as UplinkConfig
    from .ru_ul_model import RuUplink
except ImportError as error:
    raise ImportError("the RU block model needs its uplink half, RuUplink of "
                      f"dv/model/ru_ul_model.py: {error}") from error

__all__ = ["RuConfig", "RuDownlink", "RuUplink", "RuModel"]


class RuModel:
    """Both paths of one reset epoch. They share only the configuration and
    the reset, so each half keeps its own state. Each half has its own copy
    of the configuration class, built here from the same field values."""

    def __init__(self, cfg=RuConfig.DEFAULT, uplink=None):
        self.cfg = cfg
        self.downlink = RuDownlink(cfg)
        self.uplink = RuUplink(UplinkConfig(**asdict(cfg))) if uplink is None else uplink
