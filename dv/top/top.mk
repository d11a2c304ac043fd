# top-level testbench

DV_OUT := $(BUILD)/dv
DV_HARNESS := dv/harness
DV_SELFTEST := $(DV_HARNESS)/selftest
DV_SIMS := verilator sim
DV_SEED ?= 1

# The paired tests have a run on the large build in Verilator, which counts coverage, and one
# on the small build in the simulator. The long single-band tests (sample path, canceller,
# target 4, main path) run on the small build, in make test in Verilator, so that their runs
# count coverage, and a second time in the simulator in make test-long. DV_LONG_SECOND
# collects those second runs.
DV_TEST_CONFIGS := verilator-large sim-small
DV_LONG_SIM ?= verilator
DV_LONG_BUILD ?= small
DV_SECOND_SIM ?= $(filter-out $(DV_LONG_SIM),$(DV_SIMS))
DV_LONG_SECOND :=
# $(call DV_LONG_RUNS,tests): the make test run and the second run of each long test
DV_LONG_RUNS = $(foreach t,$(1),top-$(t)-$(DV_LONG_SIM)-$(DV_LONG_BUILD)-$(DV_SEED) \
  top-$(t)-$(DV_SECOND_SIM)-$(DV_LONG_BUILD)-$(DV_SEED))
DV_LONG_SECONDS = $(foreach t,$(1),top-$(t)-$(DV_SECOND_SIM)-$(DV_LONG_BUILD)-$(DV_SEED))
# $(call DV_IN_TEST,targets): the targets of make test's pairings
DV_IN_TEST = $(foreach t,$(1),$(if $(strip $(foreach c,$(DV_TEST_CONFIGS),$(findstring -$(c)-,$(t)-))),$(t)))
DV_RANDOM_STATE = +verilator+rand+reset+2 +verilator+seed+$(1)

DV_HARNESS_CPP := $(DV_HARNESS)/kg_bench.cpp $(DV_HARNESS)/kg_main.cpp
DV_MODEL_CPP := $(sort $(wildcard dv/model/*.cpp))
DV_GEN := $(PYTHON) dv/gen/kg_gen.py
DV_JOB_SNAPSHOT := $(DV_OUT)/cases/job_snapshot.bin
DV_TOP_CPP := $(sort $(wildcard dv/top/*.cpp))
DV_HEADERS := $(wildcard $(DV_HARNESS)/*.h dv/model/*.h sw/include/*.h)
DV_RTL := $(wildcard rtl/*.v rtl/*.f rtl/*/*.v rtl/*/*.f rtl/include/*.vh rtl/include/*/*.vh) $(CHECKERS)

DV_NB_large := 2
DV_NB_small := 1
DV_FRONT_verilator = $(VERILATOR)
DV_FRONT_sim = $(SIM_VERILATE)

# the Verilator build counts line, branch and user coverage, so make test leaves the data that
# make coverage merges, one file per run in DV_COV_DATA. The generated set-up code is compiled
# without optimization (see cov_cxx.sh).
DV_COV_DATA := $(abspath $(DV_OUT)/coverage-data)
DV_COV_SOURCES_verilator = $(abspath dv/coverage/kg_cov_final.sv dv/coverage/kg_cov_final.cpp)
DV_COV_FLAGS_verilator = --coverage-line --coverage-user $(DV_COV_SOURCES_verilator)
DV_COV_MAKE_verilator = -MAKEFLAGS CXX=$(abspath dv/coverage/cov_cxx.sh)
DV_COV_ENV = COV_DATA_DIR=$(DV_COV_DATA) COV_LABEL=$(1)
DV_COV_CLEAR = rm -f $(DV_COV_DATA)/$(1)-kg_top-*.dat

# every test run is timed into DV_TIMES and stopped after DV_TIMEOUT seconds, which fails it
DV_TIMES := $(TIMES_TABLE)
DV_TIMEOUT ?= 7200
DV_TIMED = $(PYTHON) $(abspath dv/timed.py) --table $(DV_TIMES) --timeout $(DV_TIMEOUT) --label $(1) --

# warnings stay fatal except those the lint waivers list with their reasons; the simulator's
# front end takes the same options. The builds take no -j of their own: their make joins the
# job server of the calling make (the + of the rules), so make -jN runs N compiles in all.
DV_VFLAGS = --cc --exe --build --assert --x-assign unique --x-initial unique \
  --top-module kg_top -O2 \
  -CFLAGS "-O2 -std=c++17 -DKG_NB=$(DV_NB_$(1)) -I$(abspath $(DV_HARNESS)) -I$(abspath dv/model) \
  -I$(abspath sw/include)"

# $(call DV_BIN,sim,build) and $(call DV_SELFTEST_BIN,sim,build)
DV_BIN = $(DV_OUT)/$(1)-$(2)/kg_top_bench
DV_SELFTEST_BIN = $(DV_OUT)/selftest-$(1)-$(2)/kg_top_bench

define DV_NEWLINE


endef

# $(call DV_CHECK_RUN,command,log,test name): the result line must be present and show no failure
define DV_CHECK_RUN
	@mkdir -p $(dir $(2))
	@mkdir -p $(DV_COV_DATA); $(call DV_COV_CLEAR,$@)
	@status=0; $(call DV_COV_ENV,$@) $(call DV_TIMED,$@) $(1) > $(2) 2>&1 || status=$$?; cat $(2); \
	line=$$(grep -E '^$(3): [0-9]+ passed, [0-9]+ failed$$' $(2) | tail -n 1); \
	if [ -z "$$line" ]; then echo "$(3): no result line (exit $$status)"; exit 1; fi; \
	if ! echo "$$line" | grep -qE ', 0 failed$$'; then exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "$(3): exit $$status"; exit 1; fi
endef

define DV_BUILD_RULES
$(call DV_BIN,$(1),$(2)): $(DV_HARNESS_CPP) $(DV_MODEL_CPP) $(DV_TOP_CPP) $(DV_HEADERS) $(DV_RTL) $(DV_COV_SOURCES_$(1))
	@mkdir -p $$(dir $$@) $(DV_COV_DATA)
	@rm -f $(DV_COV_DATA)/*-$(1)-$(2)-*.dat
	@sha1sum $$(sort $$(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh rtl/include/*/*.vh)) > $$(dir $$@)rtl.sha1
	+$(call DV_TIMED,build-$(1)-$(2)) $(DV_FRONT_$(1)) $(call DV_VFLAGS,$(2)) $(DV_COV_FLAGS_$(1)) $(DV_COV_MAKE_$(1)) \
	  -Mdir $$(dir $$@) -o kg_top_bench -F rtl/kg_$(2).f $(RTL_DIR)/lint_waivers.vlt $(CHECKERS) \
	  $(abspath $(DV_HARNESS_CPP) $(DV_MODEL_CPP) $(DV_TOP_CPP))

$(call DV_SELFTEST_BIN,$(1),$(2)): $(DV_HARNESS_CPP) $(DV_SELFTEST)/selftest.cpp $(DV_SELFTEST)/kg_top.v $(DV_HEADERS)
	@mkdir -p $$(dir $$@)
	+$(DV_FRONT_$(1)) $(call DV_VFLAGS,$(2)) -Mdir $$(dir $$@) -o kg_top_bench \
	  +incdir+rtl/include +incdir+rtl/include/$(2) $(DV_SELFTEST)/kg_top.v \
	  $(abspath $(DV_HARNESS_CPP) $(DV_SELFTEST)/selftest.cpp)

dv-build-$(1)-$(2): $(call DV_BIN,$(1),$(2))
endef

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_BUILD_RULES,$(s),$(b)))))

# harness self-test against the stand-in top
DV_SELFTEST_NAMES := selftest_regs selftest_dma selftest_fe

define DV_SELFTEST_RULE
dv-selftest-$(1)-$(2)-$(3): $(call DV_SELFTEST_BIN,$(2),$(3))
	$$(call DV_CHECK_RUN,$(call DV_SELFTEST_BIN,$(2),$(3)) --test $(1) --seed $(DV_SEED) \
	  $(call DV_RANDOM_STATE,$(DV_SEED)),$(DV_OUT)/logs/selftest-$(1)-$(2)-$(3).log,$(1))
DV_SELFTEST_TARGETS += dv-selftest-$(1)-$(2)-$(3)
endef

$(foreach t,$(DV_SELFTEST_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_SELFTEST_RULE,$(t),$(s),$(b))))))

.PHONY: dv-selftest $(DV_SELFTEST_TARGETS)
dv-selftest: $(DV_SELFTEST_TARGETS)

TOP_TESTS += $(call DV_IN_TEST,$(DV_SELFTEST_TARGETS))

# reference model checks, against the generator's C/A chips
DV_MODEL_TEST := $(DV_OUT)/model/kg_model_test
DV_CA_CHIPS := $(DV_OUT)/model/ca_chips.txt

$(DV_CA_CHIPS): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) check
	for prn in $$(seq 1 32); do $(DV_GEN) ca --prn $$prn || exit 1; done > $@

$(DV_MODEL_TEST): dv/model/test/kg_model_test.cpp $(DV_MODEL_CPP) $(wildcard dv/model/*.h) sw/include/kg_regs.h
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -Isw/include $(filter %.cpp,$^) -o $@

.PHONY: dv-model
dv-model: $(DV_MODEL_TEST) $(DV_CA_CHIPS) $(DV_JOB_SNAPSHOT)
	$(call DV_CHECK_RUN,$(DV_MODEL_TEST) $(DV_CA_CHIPS) $(DV_JOB_SNAPSHOT),$(DV_OUT)/logs/model.log,model)

TOP_TESTS += dv-model

# top-level tests; every run starts from the random state of its seed, with assertions on
DV_TOP_NAMES := regs regs_absent resets resets_missed rings job records corners power_order
DV_RANDOM_SEEDS ?= 1 2 3

$(DV_JOB_SNAPSHOT): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) snapshot --out $@ --rate 4096 --ms 2 --seed 11 --sat prn=3,cn0=50,doppler=500,delay=1000

DV_ARGS_job = --snapshot $(DV_JOB_SNAPSHOT)
DV_DEPS_job = $(DV_JOB_SNAPSHOT)
DV_ARGS_corners = --snapshot $(DV_JOB_SNAPSHOT)
DV_DEPS_corners = $(DV_JOB_SNAPSHOT)

# live L1 samples: satellite 5 at 45 dB-Hz whose code epoch falls in block 4, and a pulse
# that saturates 40 samples in block 29
DV_RECORDS_BAND := $(DV_OUT)/cases/records_band.bin
$(DV_RECORDS_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 97000 --seed 5 --sat prn=5,cn0=45,doppler=1500,delay=9112,phase=0.7 \
	  --pulse period=1000000,width=40,start=60000,amplitude=40

DV_ARGS_records = --band $(DV_RECORDS_BAND)
DV_DEPS_records = $(DV_RECORDS_BAND)
DV_ARGS_records_l5 = $(DV_ARGS_records)
DV_DEPS_records_l5 = $(DV_DEPS_records)

# the main path: 24 ms of live L1 samples, satellite 9 at 45 dB-Hz and 1,400 Hz
DV_MAINPATH_BAND := $(DV_OUT)/cases/mainpath_band.bin
$(DV_MAINPATH_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 1000000 --seed 9 --sat prn=9,cn0=45,doppler=1400,delay=12345,phase=0.3

DV_ARGS_mainpath = --band $(DV_MAINPATH_BAND)
DV_DEPS_mainpath = $(DV_MAINPATH_BAND)

# $(call DV_TOP_RULE,test,sim,build,seed)
define DV_TOP_RULE
top-$(1)-$(2)-$(3)-$(4): $(call DV_BIN,$(2),$(3)) $(DV_DEPS_$(1))
	$$(call DV_CHECK_RUN,$(call DV_BIN,$(2),$(3)) --test $(1) --seed $(4) $(DV_ARGS_$(1)) \
	  $(call DV_RANDOM_STATE,$(4)),$(DV_OUT)/logs/top-$(1)-$(2)-$(3)-$(4).log,$(1))
.PHONY: top-$(1)-$(2)-$(3)-$(4)
DV_TOP_TARGETS += top-$(1)-$(2)-$(3)-$(4)
endef

$(foreach t,$(DV_TOP_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))
$(foreach s,$(DV_SIMS),$(eval $(call DV_TOP_RULE,records_l5,$(s),large,$(DV_SEED))))
$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(foreach n,$(DV_RANDOM_SEEDS),\
  $(eval $(call DV_TOP_RULE,random_init,$(s),$(b),$(n))))))

# the main path runs about ten million core cycles
DV_MAINPATH_SIM ?= $(DV_LONG_SIM)
DV_MAINPATH_BUILD ?= $(DV_LONG_BUILD)
DV_TOP_LONG := $(DV_TOP_TARGETS)
$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_TOP_RULE,mainpath,$(s),$(b),$(DV_SEED)))))
DV_TOP_TARGETS := $(DV_TOP_LONG)

.PHONY: mainpath
mainpath: top-mainpath-$(DV_MAINPATH_SIM)-$(DV_MAINPATH_BUILD)-$(DV_SEED)

# the short main path, sized for a netlist run: 29 ms of the same satellite, one capture job
# of three bins and nine measurement records, so that the C/N0 is judged from its second
# window; not part of make test
DV_MAINPATH_SHORT_BAND := $(DV_OUT)/cases/mainpath_short_band.bin
$(DV_MAINPATH_SHORT_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 1200000 --seed 9 --sat prn=9,cn0=45,doppler=1400,delay=12345,phase=0.3

DV_ARGS_mainpath_short = --band $(DV_MAINPATH_SHORT_BAND)
DV_DEPS_mainpath_short = $(DV_MAINPATH_SHORT_BAND)
DV_TOP_LONG := $(DV_TOP_TARGETS)
$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_TOP_RULE,mainpath_short,$(s),$(b),$(DV_SEED)))))
DV_TOP_TARGETS := $(DV_TOP_LONG)

.PHONY: mainpath-short
DV_MAINPATH_SHORT_SIM ?= $(DV_MAINPATH_SIM)
mainpath-short: top-mainpath_short-$(DV_MAINPATH_SHORT_SIM)-$(DV_MAINPATH_BUILD)-$(DV_SEED)


# target 1: a signal trial loads a snapshot made with generator seed n and a noise-only trial
# one made with seed 100000 + n; each trial's log ends with its exit status, and the summary
# judges the trials. make -j runs the trials in parallel.
DV_T1_SUMMARY := $(PYTHON) dv/top/target1_summary.py
# the 20 and 20 trials run in Verilator, where a trial takes half the time it takes in the
# simulator; the 100 and 100 run in the simulator
DV_T1_SIM ?= verilator
DV_T1_BUILD ?= large
DV_T1_FULL_SIM ?= sim
DV_T1_FULL_BUILD ?= large

$(DV_OUT)/cases/t1-signal-%.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) snapshot --out $@ --rate 4096 --ms 16 --seed $* --sat prn=1,cn0=40,doppler=3200,delay=1000

$(DV_OUT)/cases/t1-noise-%.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) snapshot --out $@ --rate 4096 --ms 16 --seed $$((100000 + $*))

DV_T1_ARGS_signal :=
DV_T1_ARGS_noise := --noise-only 1

# $(call DV_T1_TRIAL_RULES,sim,build): one log per trial in target1-<sim>-<build>, named
# after its snapshot (signal-<n> or noise-<n>)
define DV_T1_TRIAL_RULES
$(DV_OUT)/target1-$(1)-$(2)/%.log: $(DV_OUT)/cases/t1-%.bin $(call DV_BIN,$(1),$(2))
	@mkdir -p $$(dir $$@)
	@mkdir -p $(DV_COV_DATA); $(call DV_COV_CLEAR,target1-$(1)-$(2)-$$*)
	@trial=$$*; seed=$$$${trial#*-}; args=; [ $$$${trial%-*} = noise ] && args="--noise-only 1"; \
	  $(call DV_COV_ENV,target1-$(1)-$(2)-$$*) $(call DV_TIMED,target1-$(1)-$(2)-$$*) \
	  $(call DV_BIN,$(1),$(2)) --test target1 --seed $$$$seed --snapshot $$< $$$$args \
	    $(call DV_RANDOM_STATE,$$$$seed) > $$@.run 2>&1; \
	  echo "exit $$$$?" >> $$@.run; mv $$@.run $$@; \
	  grep -E '^target1: (signal|noise)' $$@ || echo "target1 $$*: no result line"
endef

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_T1_TRIAL_RULES,$(s),$(b)))))

.PRECIOUS: $(DV_OUT)/cases/t1-signal-%.bin $(DV_OUT)/cases/t1-noise-%.bin

# $(call DV_T1_LOGS,sim,build,seeds)
DV_T1_LOGS = $(foreach n,$(3),$(DV_OUT)/target1-$(1)-$(2)/signal-$(n).log $(DV_OUT)/target1-$(1)-$(2)/noise-$(n).log)

.PHONY: target1 target1-full
target1: $(call DV_T1_LOGS,$(DV_T1_SIM),$(DV_T1_BUILD),$(shell seq 1 20))
	$(DV_T1_SUMMARY) --name target1 $^

target1-full: $(call DV_T1_LOGS,$(DV_T1_FULL_SIM),$(DV_T1_FULL_BUILD),$(shell seq 1 100))
	$(DV_T1_SUMMARY) --name target1-full $^

# one trial of each kind on every simulator and build
define DV_T1_SMOKE_RULE
top-target1-$(1)-$(2)-$(3): $(call DV_BIN,$(1),$(2)) $(DV_OUT)/cases/t1-$(3)-1.bin
	$$(call DV_CHECK_RUN,$(call DV_BIN,$(1),$(2)) --test target1 --seed 1 --snapshot $(DV_OUT)/cases/t1-$(3)-1.bin \
	  $(DV_T1_ARGS_$(3)) $(call DV_RANDOM_STATE,1),$(DV_OUT)/logs/top-target1-$(1)-$(2)-$(3).log,target1)
.PHONY: top-target1-$(1)-$(2)-$(3)
DV_TOP_TARGETS += top-target1-$(1)-$(2)-$(3)
endef

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(foreach k,signal noise,$(eval $(call DV_T1_SMOKE_RULE,$(s),$(b),$(k))))))

.PHONY: dv-top
dv-top: $(DV_TOP_TARGETS)

# make test takes targets 1 and 2 from the acquisition unit's trials (test-acq-target1) and
# runs one signal and one noise trial per build here; make target1 and target2 run the 20
# and 20 trials through the whole top
TOP_TESTS += $(call DV_IN_TEST,$(DV_TOP_TARGETS)) $(call DV_LONG_RUNS,mainpath)
DV_LONG_SECOND += $(call DV_LONG_SECONDS,mainpath)

# the simulator's core cycle rate on each build's top level, for sizing the test plan
DV_SIMRATE_CYCLES ?= 200000

.PHONY: simrate
simrate: $(foreach b,$(BUILDS),$(call DV_BIN,sim,$(b)))
	$(foreach b,$(BUILDS),$(call DV_CHECK_RUN,$(call DV_BIN,sim,$(b)) --test simrate --cycles $(DV_SIMRATE_CYCLES),\
	  $(DV_OUT)/logs/simrate-$(b).log,simrate)$(DV_NEWLINE))
	@for b in $(BUILDS); do printf '%s: ' $$b; grep -E '^simrate: [0-9]+ bands' $(DV_OUT)/logs/simrate-$$b.log; done
