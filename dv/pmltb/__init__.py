# Top-level testbench
