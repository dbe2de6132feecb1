# Front end unit test: both blanking builds, random start state
TB_PARAMETERS_frontend := BLANKING_EN
TB_DUT_frontend        := pa_frontend

TESTS += frontend:random:1:default
TESTS += frontend:random:2:default
TESTS += frontend:random:3:default
TESTS += frontend:random:1:minimal
TESTS += frontend:random:2:minimal
TESTS += frontend:exact_rates:1:default
TESTS += frontend:exact_rates:2:minimal
