# Line, branch and cover point coverage of the shipped RTL

COVERAGE_DIR := build/coverage
COVERAGE_MIN ?= 90

# Builds with coverage run about half as fast, and the tests run side by side
COVERAGE_TIME_SCALE ?= 3

.PHONY: coverage
coverage:
	@python3 dv/coverage/coverage.py --makefile $(firstword $(MAKEFILE_LIST)) \
		--least $(COVERAGE_MIN) --time-scale $(COVERAGE_TIME_SCALE) --out $(COVERAGE_DIR)
