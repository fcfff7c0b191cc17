"""Transaction-level reference model of Amber-T2T."""

from .amb_model import AmbModel, FrameOutcome, Message, Fire, Order, ModelUndefined

__all__ = ["AmbModel", "FrameOutcome", "Message", "Fire", "Order", "ModelUndefined"]
