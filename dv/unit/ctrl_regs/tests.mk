# Register file unit tests, each build from a random start state
TB_PARAMETERS_ctrl_regs := $(BUILD_PARAMETERS)
TB_DUT_ctrl_regs        := pa_ctrl_regs

TESTS += ctrl_regs:all:1:default
TESTS += ctrl_regs:all:2:minimal
TESTS += ctrl_regs:all:3:default
