# Mutation testing: one table of one-line RTL faults, each run against its test
SWL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

MUTANTS_DIR := $(SWL_ROOT)/dv/mutants
MUTANTS_TABLE ?= $(MUTANTS_DIR)/mutants.tsv
COUNT ?= 30

.PHONY: mutants mutants-draw

# A table is drawn once, and later draws only add rows. FILES limits a draw
# to some files, as globs relative to the root.
mutants-draw:
	@test -n "$(SEED)" || { echo "mutants-draw: give the seed, as in SEED=1234"; exit 1; }
	@if [ -e $(MUTANTS_TABLE) ] && [ "$(APPEND)" != 1 ]; then \
	  echo "mutants-draw: $(MUTANTS_TABLE) exists, use APPEND=1 to add rows"; exit 1; \
	fi
	@python3 $(MUTANTS_DIR)/draw.py --seed $(SEED) --count $(COUNT) --out $(MUTANTS_TABLE) \
	  $(if $(filter 1,$(APPEND)),--append) $(if $(FILES),--files $(FILES))

mutants:
	@python3 $(MUTANTS_DIR)/run.py --table $(MUTANTS_TABLE) \
	  $(if $(MUTANTS_JOBS),-j $(MUTANTS_JOBS)) $(MUTANTS)
