"""Abacus-HCE reference models: the engine job model and the plain-Python Keccak sponge."""
