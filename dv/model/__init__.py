"""Marmande-UWB transaction-level reference model."""
