"""Ambert-QEC transaction-level reference model."""

TYPE_X = 0
TYPE_Z = 1
BASIS_Z = 0
BASIS_X = 1
