# Reference model self-test in both builds

.PHONY: test-model
test-model:
	scripts/run_tests.sh blh_model_tb blh_model_tb:large
