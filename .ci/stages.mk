# CI targets under one job server

SHELL := /bin/bash
STAGES ?= coverage formal mutants test lint elab
CI_LOGS ?= build/ci

.PHONY: all $(STAGES)
all: $(STAGES)

# Run one target into its own log, then show the log with the target's wall and CPU time.
# The recipe leaves the verdict in the result file and always ends well, so that make starts every
# target without -k, which would pass down to the mutants' own makes and let them run on after a kill.
$(STAGES):
	+@mkdir -p $(CI_LOGS); rm -f $(CI_LOGS)/$@.result; \
	echo "ci: make $@ started"; \
	start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -f Makefile $@ > $(CI_LOGS)/$@.log 2>&1 || status=$$?; \
	wall=$$(( $$(date +%s) - start )); \
	times > $(CI_LOGS)/$@.times; \
	cpu=$$(awk 'END { for (i = 1; i <= 2; i++) { split($$i, part, /[ms]/); total += part[1] * 60 + part[2] } printf "%.0f", total }' $(CI_LOGS)/$@.times); \
	echo "$@ $$status $$wall $$cpu" > $(CI_LOGS)/$@.result; \
	if [ $$status -eq 0 ]; then verdict="passed"; else verdict="failed with status $$status"; fi; \
	{ echo "ci: ---- make $@ ----"; cat $(CI_LOGS)/$@.log; \
	  echo "ci: make $@ $$verdict in $$wall s, $$cpu s of CPU"; } | flock $(CI_LOGS)/print.lock cat
