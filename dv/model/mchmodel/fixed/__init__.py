"""Bit-true unit models, one module per unit document."""
