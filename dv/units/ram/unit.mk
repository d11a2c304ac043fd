# RAM wrappers at the last word: every word of shapes with a spare bank select value, a single
# bank, a single lane and fewer words than a tile, in the behavioural view and the macro view
# of synthesis. It is not
# among the unit tests of make test, whose coverage runner has not been tried on the macro
# models.
RAM_BOUND_DIR := dv/units/ram
RAM_BOUND_BUILD = $(BUILD)/ram_bound
RAM_BOUND_SOURCES = $(RAM_BOUND_DIR)/tb_ram_bound.sv $(RAM_BOUND_DIR)/ram_bound_1r1w.sv \
  $(RAM_BOUND_DIR)/ram_bound_sp.sv rtl/lib/kg_lib_ram_1r1w.v rtl/lib/kg_lib_ram_sp.v

.PHONY: test-ram-bound

test-ram-bound:
	@mkdir -p $(RAM_BOUND_BUILD)
	$(call sim_run,tb_ram_bound,1,$(RAM_BOUND_SOURCES)) > $(RAM_BOUND_BUILD)/flop.log 2>&1 \
	  || { tail -20 $(RAM_BOUND_BUILD)/flop.log; echo "tb_ram_bound flop: simulator error"; exit 1; }
	@tail -1 $(RAM_BOUND_BUILD)/flop.log
	@grep -q '^tb_ram_bound flop: [0-9]* passed, 0 failed' $(RAM_BOUND_BUILD)/flop.log
	$(call sim_run,tb_ram_bound,1,$(RAM_BOUND_SOURCES) -D SYNTHESIS -F rtl/lib/models/models.f) \
	  > $(RAM_BOUND_BUILD)/macro.log 2>&1 \
	  || { tail -20 $(RAM_BOUND_BUILD)/macro.log; echo "tb_ram_bound macro: simulator error"; exit 1; }
	@tail -1 $(RAM_BOUND_BUILD)/macro.log
	@grep -q '^tb_ram_bound macro: [0-9]* passed, 0 failed' $(RAM_BOUND_BUILD)/macro.log
