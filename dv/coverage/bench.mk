# Coverage settings for a cocotb bench on Verilator, read after its own Makefile

COMPILE_ARGS += --coverage-line --coverage-user
COCOTB_PLUSARGS += +verilator+coverage+file+$(SIM_BUILD)/coverage.dat
