# csd_gmatch unit test, run from the repository root

UNIT_TESTS += test-gmatch

.PHONY: test-gmatch test-gmatch-full
test-gmatch:
	@bash dv/unit/csd_gmatch/run.sh

# Budget case on the full-size build, slower to compile, so not part of UNIT_TESTS
test-gmatch-full:
	@bash dv/unit/csd_gmatch/run.sh full
