# host interface and dma unit tests
HOST_DIR := dv/units/host
HOST_OUT = $(BUILD)/host
HOST_TESTS := regs rings errors reset softrst abort irq load
HOST_SEED ?= 1
HOST_SOURCES = -F $(RTL_DIR)/lib/lib.f -F $(RTL_DIR)/host/host.f dv/checkers/kg_host_checker.sv \
  dv/checkers/kg_host_cover.sv \
  +incdir+$(HOST_DIR) $(HOST_DIR)/tb_host_axi_mem.sv $(HOST_DIR)/tb_host.sv
HOST_SIM = $(SIM) $(SIM_FLAGS) +incdir+$(RTL_DIR)/include --top tb_host --seed $(HOST_SEED)

# run one test, then require its closing line with no failure and a clean exit
define host_run
	@mkdir -p $(HOST_OUT)
	@$(HOST_SIM) $(2) $(HOST_SOURCES) +TEST=$(1) +NAME=$(3) > $(HOST_OUT)/$(3).log 2>&1; \
	  status=$$?; \
	  line=$$(grep -E '^$(3): [0-9]+ passed, [0-9]+ failed$$' $(HOST_OUT)/$(3).log); \
	  echo "$${line:-$(3): no closing line}"; \
	  if [ $$status -ne 0 ] || [ -z "$$line" ] || ! echo "$$line" | grep -q ' 0 failed$$'; then \
	    tail -n 30 $(HOST_OUT)/$(3).log; exit 1; fi
endef

.PHONY: test-host $(addprefix test-host-,$(HOST_TESTS)) test-host-random test-host-large

test-host: $(addprefix test-host-,$(HOST_TESTS)) test-host-random test-host-large

$(addprefix test-host-,$(HOST_TESTS)): test-host-%:
	$(call host_run,$*,+incdir+$(RTL_DIR)/include/small,$*)

test-host-random:
	$(call host_run,random,+incdir+$(RTL_DIR)/include/small $(call SIM_RANDOM_STATE,7,kg_host_top),random)

test-host-large:
	$(call host_run,regs,+incdir+$(RTL_DIR)/include/large +LARGE,regs_large)

UNIT_TESTS += test-host
