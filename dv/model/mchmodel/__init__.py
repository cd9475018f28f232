"""Machias-OFDM reference model: burst generator, channel, bit-true units and floating twin."""
