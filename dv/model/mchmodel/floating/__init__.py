"""Floating-point twin of the receiver algorithms, used for the error-bound targets."""
