# target 1 through the sample path: a signal trial plays the analog file of generator seed n
# (the worked case at the noise level the AGC regulates, code phase 1,000 snapshot samples for
# a capture from band sample 102,316, exactly), a noise-only trial that of seed 100000 + n. The
# front-end, canceller and resampler models form the snapshot, which is loaded by DMA and
# searched by the RTL with the target 1 job, about 700,000 core cycles a trial.
# target1-path (20 + 20) runs alone, target1-path-full (100 + 100) in make coverage. The
# 40 trials take about 2,500 CPU seconds, which CI's test step cannot hold on two cores.
# target1-path-top plays trial 1 through the whole top and checks the models against it, in
# Verilator in make test and in the simulator in make test-long.
DV_T1P_SIM ?= $(DV_LONG_SIM)
DV_T1P_BUILD ?= $(DV_LONG_BUILD)
DV_T1P_TOP_SIM ?= $(DV_LONG_SIM)
DV_T1P_NOISE := 3.07
DV_T1P_SAT := prn=1,cn0=40,doppler=3200,delay=30475.734375
DV_T1P_SAMPLES := 770000

# the analog file of a trial is made in its folder and removed after the run (6 MB each)
# $(call DV_T1P_TRIAL_RULES,sim,build)
define DV_T1P_TRIAL_RULES
$(DV_OUT)/target1path-$(1)-$(2)/%.log: $(call DV_BIN,$(1),$(2)) dv/gen/kg_gen.py dv/top/path.mk
	@mkdir -p $$(dir $$@) $(DV_COV_DATA); $(call DV_COV_CLEAR,target1path-$(1)-$(2)-$$*)
	@trial=$$*; seed=$$$${trial#*-}; gen_seed=$$$$seed; sat="--sat $(DV_T1P_SAT)"; args=; \
	  if [ $$$${trial%-*} = noise ]; then gen_seed=$$$$((100000 + seed)); sat=; args="--noise-only 1"; fi; \
	  analog=$$(@:.log=.bin); \
	  $(DV_GEN) analog --out $$$$analog --samples $(DV_T1P_SAMPLES) --seed $$$$gen_seed --noise $(DV_T1P_NOISE) \
	    $$$$sat > /dev/null || { echo "target1-path $$*: no analog file"; exit 1; }; \
	  $(call DV_COV_ENV,target1path-$(1)-$(2)-$$*) $(call DV_TIMED,target1path-$(1)-$(2)-$$*) \
	  $(call DV_BIN,$(1),$(2)) --test target1 --seed $$$$seed --analog $$$$analog $$$$args \
	    $(call DV_RANDOM_STATE,$$$$seed) > $$@.run 2>&1; \
	  echo "exit $$$$?" >> $$@.run; rm -f $$$$analog; mv $$@.run $$@; \
	  grep -E '^target1: (signal|noise)' $$@ || echo "target1-path $$*: no result line"
endef

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_T1P_TRIAL_RULES,$(s),$(b)))))

# $(call DV_T1P_LOGS,sim,build,seeds)
DV_T1P_LOGS = $(foreach n,$(3),$(DV_OUT)/target1path-$(1)-$(2)/signal-$(n).log \
  $(DV_OUT)/target1path-$(1)-$(2)/noise-$(n).log)

.PHONY: target1-path target1-path-full target1-path-top
target1-path: $(call DV_T1P_LOGS,$(DV_T1P_SIM),$(DV_T1P_BUILD),$(shell seq 1 20))
	$(DV_T1_SUMMARY) --name target1-path $^

target1-path-full: $(call DV_T1P_LOGS,$(DV_T1P_SIM),$(DV_T1P_BUILD),$(shell seq 1 100))
	$(DV_T1_SUMMARY) --name target1-path-full $^

DV_T1P_TOP_ANALOG := $(DV_OUT)/cases/t1p-signal-1.bin
$(DV_T1P_TOP_ANALOG): dv/gen/kg_gen.py dv/top/path.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples $(DV_T1P_SAMPLES) --seed 1 --noise $(DV_T1P_NOISE) --sat $(DV_T1P_SAT)

DV_ARGS_target1_path_top = --analog $(DV_T1P_TOP_ANALOG)
DV_DEPS_target1_path_top = $(DV_T1P_TOP_ANALOG)
DV_T1P_KEEP := $(DV_TOP_TARGETS)
DV_TOP_TARGETS :=
$(eval $(call DV_TOP_RULE,target1_path_top,$(DV_T1P_TOP_SIM),$(DV_T1P_BUILD),1))
target1-path-top: $(DV_TOP_TARGETS)
$(eval $(call DV_TOP_RULE,target1_path_top,$(DV_SECOND_SIM),$(DV_T1P_BUILD),1))
DV_TOP_TARGETS := $(DV_T1P_KEEP) $(DV_TOP_TARGETS)

TOP_TESTS += top-target1_path_top-$(DV_T1P_TOP_SIM)-$(DV_T1P_BUILD)-1 \
  top-target1_path_top-$(DV_SECOND_SIM)-$(DV_T1P_BUILD)-1
DV_LONG_SECOND += top-target1_path_top-$(DV_SECOND_SIM)-$(DV_T1P_BUILD)-1

# the post-correlation loss of the same satellite after each stage of the models, outside
# make test; the peak delays are read again at 60 dB-Hz, where the noise no longer moves them
DV_PATH_STAGES := $(DV_OUT)/path/path_stages
DV_PATH_LOSS_TRIALS ?= 20
DV_PATH_DELAY_TRIALS ?= 4
DV_PATH_LOSS_ARGS ?=

$(DV_PATH_STAGES): dv/path/path_stages.cpp dv/units/acq/acq_snap_util.h $(DV_MODEL_CPP) $(wildcard dv/model/*.h) sw/include/kg_regs.h
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -Isw/include $(filter %.cpp,$^) -o $@

.PHONY: acq-path-loss
acq-path-loss: $(DV_PATH_STAGES)
	$(PYTHON) dv/path/path_loss.py --tool $(DV_PATH_STAGES) --gen dv/gen/kg_gen.py --dir $(DV_OUT)/path/loss \
	  --count $(DV_PATH_LOSS_TRIALS) $(DV_PATH_LOSS_ARGS) > $(DV_OUT)/path/loss.log 2>&1; status=$$?; cat $(DV_OUT)/path/loss.log; \
	  $(PYTHON) dv/path/path_loss.py --tool $(DV_PATH_STAGES) --gen dv/gen/kg_gen.py --dir $(DV_OUT)/path/delay \
	  --count $(DV_PATH_DELAY_TRIALS) --cn0 60 $(DV_PATH_LOSS_ARGS) > $(DV_OUT)/path/delay.log 2>&1 || status=1; \
	  cat $(DV_OUT)/path/delay.log; exit $$status
