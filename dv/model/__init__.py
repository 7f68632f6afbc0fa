"""Flint-DDRC verification models: configuration, register map, address map, SECDED, DDR4
device with DFI PHY, and the transaction-level reference model."""
