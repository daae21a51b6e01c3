"""Top-level testbench of Nuthatch-SLS."""
