# the post-correlation loss of the same satellite after each stage of the models, outside
# make test; the peak delays are read again at 60 dB-Hz, where the noise no longer moves them
DV_PATH_STAGES := $(DV_OUT)/path/path_stages
DV_PATH_LOSS_TRIALS ?= 20
DV_PATH_DELAY_TRIALS ?= 4

$(DV_PATH_STAGES): dv/path/path_stages.cpp $(DV_MODEL_CPP) $(wildcard dv/model/*.h) sw/include/kg_regs.h
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -Isw/include $(filter %.cpp,$^) -o $@

.PHONY: acq-path-loss
acq-path-loss: $(DV_PATH_STAGES)
	$(PYTHON) dv/path/path_loss.py --tool $(DV_PATH_STAGES) --gen dv/gen/kg_gen.py --dir $(DV_OUT)/path/loss \
	  --count $(DV_PATH_LOSS_TRIALS) > $(DV_OUT)/path/loss.log 2>&1; status=$$?; cat $(DV_OUT)/path/loss.log; \
	  $(PYTHON) dv/path/path_loss.py --tool $(DV_PATH_STAGES) --gen dv/gen/kg_gen.py --dir $(DV_OUT)/path/delay \
	  --count $(DV_PATH_DELAY_TRIALS) --cn0 60 > $(DV_OUT)/path/delay.log 2>&1 || status=1; \
	  cat $(DV_OUT)/path/delay.log; exit $$status
