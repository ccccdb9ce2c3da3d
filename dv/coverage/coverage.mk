# COVERAGE
# Judges the coverage data that make test leaves in every run folder, so it
# never runs a test itself and fails if a run's data is missing. The runs of
# make test-long are not judged.
COV_EXCLUSIONS := dv/coverage/exclusions.txt

.PHONY: coverage
coverage:
	python3 dv/coverage/judge.py --build $(BUILD) --exclusions $(COV_EXCLUSIONS) --tests "$(CI_TESTS)"
