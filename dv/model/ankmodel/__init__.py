"""Bit-true reference model of the Ankogel-MIMO build S data path."""
