"""Testbench components shared by the Machala-MC tests."""
