# Transaction-level model of the readout engine
from .model import BlockModel
from .period import joint_period

__all__ = ["BlockModel", "joint_period"]
