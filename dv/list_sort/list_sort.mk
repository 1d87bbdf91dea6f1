# ============================================================================
# list_sort.mk : selection network and list unit tests
# ============================================================================

# Shares DV_DIR, DV_RTL_DEPS and DV_VERILATOR with dv/core/core.mk, which the top
# Makefile includes first.

LIST_SORT_DIR := $(DV_DIR)/tb_list_sort
LIST_SORT_BIN := $(LIST_SORT_DIR)/Vtb_list_sort
LIST_SORT_TB  := $(DV_COMMON) dv/list_sort/tb_list_sort.sv

LIST_DIR      := $(DV_DIR)/tb_list
LIST_BIN      := $(LIST_DIR)/Vtb_list
LIST_TB       := $(DV_COMMON) dv/list_sort/tb_list.sv

LIST_BENCHES  := tb_list_sort tb_list
LIST_RUN      := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

.PHONY: test-list-sort

$(LIST_SORT_BIN): $(LIST_SORT_TB) $(DV_RTL_DEPS) dv/common/dv.vlt dv/list_sort/list_sort.mk
	@mkdir -p $(LIST_SORT_DIR)
	@echo "tb_list_sort: building in $(LIST_SORT_DIR)"
	@$(DV_VERILATOR) $(LIST_SORT_TB) --top-module tb_list_sort --Mdir $(LIST_SORT_DIR) \
	  > $(LIST_SORT_DIR)/build.log 2>&1 || { tail -n 40 $(LIST_SORT_DIR)/build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(LIST_SORT_DIR)/build.log || { rm -f $@; exit 1; }

$(LIST_BIN): $(LIST_TB) $(DV_RTL_DEPS) dv/common/dv.vlt dv/list_sort/list_sort.mk
	@mkdir -p $(LIST_DIR)
	@echo "tb_list: building in $(LIST_DIR)"
	@$(DV_VERILATOR) $(LIST_TB) --top-module tb_list --Mdir $(LIST_DIR) \
	  > $(LIST_DIR)/build.log 2>&1 || { tail -n 40 $(LIST_DIR)/build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(LIST_DIR)/build.log || { rm -f $@; exit 1; }

# Both benches run, and either one failing fails the target
test-list-sort: $(LIST_SORT_BIN) $(LIST_BIN)
	@failed=0; \
	for bench in $(LIST_BENCHES); do \
	  dir=$(DV_DIR)/$$bench; log=$$dir/test.log; \
	  if $$dir/V$$bench $(LIST_RUN) $(SIM_ARGS) > $$log 2>&1 && grep -q "^$$bench: PASS" $$log; then \
	    grep "^$$bench:" $$log; \
	  else \
	    failed=$$((failed + 1)); echo "$$bench: FAILED, see $$log"; grep -m 3 'FAIL' $$log || tail -n 5 $$log; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]
