# Shared testbench code
