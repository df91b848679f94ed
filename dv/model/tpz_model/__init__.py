# =============================================================================
# __init__.py : reference model of the binner and tile back end
# =============================================================================
from . import formats, fp, raster, render, scene, shade  # noqa: F401
