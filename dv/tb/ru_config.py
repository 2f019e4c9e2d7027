# =============================================================================
# ru_config.py : RU configuration named by the suite
# =============================================================================

import os

# The suite names the configuration of its top level in this variable, as
# the name of a configuration of the package (DEFAULT, SMALL or MEDIUM)
VARIABLE = "FHC_RU_CFG"


def suite_config(config_class):
    """The configuration that the suite names, as an instance of the model's
    own configuration class, or DEFAULT when the suite names none."""
    name = os.environ.get(VARIABLE, "").strip().upper() or "DEFAULT"
    cfg = getattr(config_class, name, None)
    if not isinstance(cfg, config_class):
        raise ValueError(f"{VARIABLE}={name} names no configuration of the RU model")
    return cfg
