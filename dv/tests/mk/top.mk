# Top-level tests: kg_top with the testbench's ADC, AXI4-Lite, AXI4 memory and
# PPS models. The small build serves eight tests and the shipped build two, so
# each build is made once under a lock when the suite runs tests in parallel.
TESTS += top_smoke_small top_rings top_prompt_burst top_smoke_shipped top_dme

# The tracking scenarios need hundreds of milliseconds of signal at about 3
# CPU-seconds per millisecond, so they run in make test-long, outside CI. The
# short end-to-end flow (about 300 ms of signal) is the one exception.
LONG_TESTS += top_e2e top_slip_validity top_dme_long
TESTS += top_latency_small top_e2e_short
LONG_TESTS += top_loop_latency top_side_peak

# Acquisition at the top level. The cold search and the reacquisition behind a
# full queue need 13 to 15 minutes of simulation each, so they run in make
# test-long
TESTS += top_acq_refuse
LONG_TESTS += top_acq_cold top_acq_queue
# The cold search of the whole code runs at 256 lanes in a build of its own
LONG_TESTS += top_acq_cold_full

TOP_BUILD := $(BUILD)/top
TOP_TB := dv/tb/common/kg_regs_pkg.sv dv/tb/top/top_axil_host.sv dv/tb/top/top_axi_mem.sv dv/tb/top/top_adc_src.sv \
	dv/tb/top/top_corner_mon.sv dv/tb/top/top_pps_src.sv dv/tb/top/tb_top.sv
TOP_DEPS := $(TOP_TB) $(wildcard dv/tb/top/*.svh) $(wildcard rtl/*/*.sv rtl/*/*.f rtl/*.f)

.PHONY: test-top_smoke_small test-top_rings test-top_prompt_burst test-top_e2e \
	test-top_slip_validity test-top_smoke_shipped test-top_e2e_short test-top_loop_latency \
	test-top_side_peak test-top_latency_small test-top_acq_cold test-top_acq_refuse \
	test-top_acq_queue test-top_acq_cold_full

# Generated C++ in files and functions of at most 10,000 statements, so that
# the compile spreads over the build's jobs and no one file dominates it.
# The files are not grouped, because groups follow the job count: a build
# with another TOP_JOBS, or a mutant copy, would then miss the compiler cache
# in every file. The suite gives the top builds more compile jobs (TOP_JOBS),
# because the small build and top_e2e_short are the longest path of make test.
VL_TOP_SPLIT := --output-split 10000 --output-split-cfuncs 10000 $(VL_UNGROUPED)
TOP_JOBS ?= $(JOBS)
VL_TOP_FLAGS = $(subst -j $(JOBS),-j $(TOP_JOBS),$(VL_TEST_FLAGS)) $(VL_TOP_SPLIT)

# Design C++ of the small build at -O2, because its twelve tests in make test
# simulate for several times longer than the build takes. The shipped
# build's one test there is too short to repay it, so that build goes the
# other way, to -Og, which compiles faster and runs nearly as fast as -O1.
TOP_OPT_SMALL := -O2
TOP_OPT_SHIPPED := -Og
TOP_OPT_ACQ256 := -O1
top_flags = $(subst OPT_FAST=-O1,OPT_FAST=$(1),$(VL_TOP_FLAGS))

define top_build
	mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/$(1).lock sh -c '[ -x $(TOP_BUILD)/$(1)/Vtb_top ] && \
		[ -z "$$(find $(TOP_DEPS) -newer $(TOP_BUILD)/$(1)/Vtb_top | head -n 1)" ] || \
		$(VERILATOR) $(call top_flags,$(3)) --top-module tb_top $(2) --Mdir $(TOP_BUILD)/$(1) \
		-o Vtb_top -Idv/tb/top -f rtl/kg_top.f $(TOP_TB) > $(TOP_BUILD)/$(1).build.log 2>&1 || \
		{ tail -n 40 $(TOP_BUILD)/$(1).build.log; exit 1; }'
endef

# Generate samples, run the scenario, then check the records against the truth
define top_run
	python3 dv/scripts/top_gen.py $(2) $(TOP_BUILD)/$(1) $(4)
	$(TOP_BUILD)/$(3)/Vtb_top $(VL_RUN_FLAGS) +test=$(1) +dir=$(TOP_BUILD)/$(1) \
		| tee $(TOP_BUILD)/$(1)/run.log
	grep -q "^PASS $(1)" $(TOP_BUILD)/$(1)/run.log
	python3 dv/scripts/top_check.py $(2) $(TOP_BUILD)/$(1) | tee $(TOP_BUILD)/$(1)/check.log
	grep -q "^PASS top_check" $(TOP_BUILD)/$(1)/check.log
endef

$(TOP_BUILD)/small/Vtb_top: $(TOP_DEPS)
	$(call top_build,small,,$(TOP_OPT_SMALL))

$(TOP_BUILD)/shipped/Vtb_top: $(TOP_DEPS)
	$(call top_build,shipped,-GShipped=1,$(TOP_OPT_SHIPPED))

$(TOP_BUILD)/acq256/Vtb_top: $(TOP_DEPS)
	$(call top_build,acq256,-GAcqLanes=256,$(TOP_OPT_ACQ256))

test-top_smoke_small: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_smoke_small,smoke,small)

test-top_rings: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_rings,rings,small)

test-top_prompt_burst: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_prompt_burst,burst,small)

test-top_e2e: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_e2e,e2e,small)

test-top_slip_validity: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_slip_validity,slip,small)

test-top_smoke_shipped: $(TOP_BUILD)/shipped/Vtb_top
	$(call top_run,top_smoke_shipped,shipped,shipped)

test-top_e2e_short: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_e2e_short,e2e_short,small)

test-top_side_peak: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_side_peak,side_peak,small)

test-top_loop_latency: $(TOP_BUILD)/shipped/Vtb_top
	$(call top_run,top_loop_latency,latency,shipped)

test-top_latency_small: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_latency_small,latency_small,small)
test-top_acq_cold: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_acq_cold,acq_cold,small)

test-top_acq_refuse: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_acq_refuse,acq_refuse,small)

test-top_acq_queue: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_acq_queue,acq_queue,small)

test-top_acq_cold_full: $(TOP_BUILD)/acq256/Vtb_top
	$(call top_run,top_acq_cold_full,acq_cold_full,acq256)

# DME-like pulse pairs: a clean run, then blanking on and off
.PHONY: test-top_dme test-top_dme_long
test-top_dme: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_dme,dme,small)

test-top_dme_long: $(TOP_BUILD)/small/Vtb_top
	$(call top_run,top_dme_long,dme_long,small)

# Host stops of a handover's source around the load and n1 (about 105 ms of
# signal). An assertion of the design only counts as an error here, so that
# every case still runs, and fails the test through the log.
# Each needs about 105 ms of signal for seven synced sources, so only the
# cases at the command bus run in make test
TESTS += top_ho_snoop_wait
LONG_TESTS += top_ho_snoop
.PHONY: test-top_ho_snoop test-top_ho_snoop_wait
test-top_ho_snoop test-top_ho_snoop_wait: test-%: $(TOP_BUILD)/small/Vtb_top
	python3 dv/scripts/top_gen.py ho_snoop $(TOP_BUILD)/$*
	$(TOP_BUILD)/small/Vtb_top $(VL_RUN_FLAGS) +verilator+error+limit+100 +test=$* \
		+dir=$(TOP_BUILD)/$* | tee $(TOP_BUILD)/$*/run.log
	grep -q "^PASS $*" $(TOP_BUILD)/$*/run.log
	! grep -q "%Error" $(TOP_BUILD)/$*/run.log
