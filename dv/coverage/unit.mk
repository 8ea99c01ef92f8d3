# =============================================================================
# unit.mk
# Coverage runs of the unit testbenches
# =============================================================================

# Read after a unit Makefile, whose builds, seeds and flags it reuses. Each
# run names its own data file, and the unit's files are merged into unit.dat.

VFLAGS += --coverage-line --coverage-user $(COV_VLT)

.PHONY: coverage-cnu coverage-sched

# -----------------------------------------------------------------------------
# Check node unit
# -----------------------------------------------------------------------------

coverage-cnu: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vnyl_cnu_tb)
	for config in $(CONFIGS); do \
	  for seed in $(SEEDS); do \
	    log=$(BUILD)/$$config/seed$$seed.log; \
	    $(BUILD)/$$config/Vnyl_cnu_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	      +jobs=$(JOBS) +verilator+coverage+file+$(BUILD)/$$config/seed$$seed.dat > $$log 2>&1 || \
	      { echo "coverage: cnu $$config seed $$seed failed, see $$log"; exit 1; }; \
	    grep -q "^PASS" $$log || { echo "coverage: cnu $$config seed $$seed did not pass"; exit 1; }; \
	    test -s $(BUILD)/$$config/seed$$seed.dat || { echo "coverage: no data from $$log"; exit 1; }; \
	  done; \
	done
	verilator_coverage --write $(BUILD)/unit.dat \
	  $(foreach config,$(CONFIGS),$(foreach seed,$(SEEDS),$(BUILD)/$(config)/seed$(seed).dat))

# -----------------------------------------------------------------------------
# Scheduler and termination, and the core at 256 and 32 lanes
# -----------------------------------------------------------------------------

coverage-sched: $(BUILD)/sched/Vnyl_sched_tb $(BUILD)/core256/Vnyl_sched_tb $(BUILD)/core32/Vnyl_sched_tb
	for seed in $(SEEDS); do \
	  log=$(BUILD)/sched_seed$$seed.log; \
	  $(BUILD)/sched/Vnyl_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed \
	    +random=$(RANDOM) +verilator+coverage+file+$(BUILD)/sched_seed$$seed.dat > $$log 2>&1 || \
	    { echo "coverage: sched seed $$seed failed, see $$log"; exit 1; }; \
	  grep -q "nyl_sched_tb: PASSED" $$log || { echo "coverage: sched seed $$seed did not pass"; exit 1; }; \
	  test -s $(BUILD)/sched_seed$$seed.dat || { echo "coverage: no data from $$log"; exit 1; }; \
	done
	for lanes in 256 32; do \
	  for seed in $(CORE_SEEDS); do \
	    log=$(BUILD)/core$${lanes}_seed$$seed.log; \
	    $(BUILD)/core$$lanes/Vnyl_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed \
	      +random=$(CORE_RANDOM) +verilator+coverage+file+$(BUILD)/core$${lanes}_seed$$seed.dat \
	      > $$log 2>&1 || { echo "coverage: core$$lanes seed $$seed failed, see $$log"; exit 1; }; \
	    grep -q "nyl_sched_tb: PASSED" $$log || \
	      { echo "coverage: core$$lanes seed $$seed did not pass"; exit 1; }; \
	    test -s $(BUILD)/core$${lanes}_seed$$seed.dat || { echo "coverage: no data from $$log"; exit 1; }; \
	  done; \
	done
	verilator_coverage --write $(BUILD)/unit.dat $(foreach seed,$(SEEDS),$(BUILD)/sched_seed$(seed).dat) \
	  $(foreach lanes,256 32,$(foreach seed,$(CORE_SEEDS),$(BUILD)/core$(lanes)_seed$(seed).dat))

# Rebuild when the coverage scope changes
$(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vnyl_cnu_tb) $(BUILD)/sched/Vnyl_sched_tb \
  $(BUILD)/core256/Vnyl_sched_tb $(BUILD)/core32/Vnyl_sched_tb: $(COV_VLT)
