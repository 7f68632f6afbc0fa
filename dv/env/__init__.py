"""Flint-DDRC pyuvm environment."""
