// Simulation of the carry-select adder harness. Paths are relative to the repository root.
rtl/fp/nh_carry_select_add.sv
formal/csadd/nh_fv_csadd.sv
formal/csadd/nh_fv_csadd_tb.sv
