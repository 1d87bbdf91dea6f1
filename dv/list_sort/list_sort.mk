# ============================================================================
# list_sort.mk : tb_list_sort build and test
# ============================================================================

# Shares DV_DIR, DV_RTL_DEPS and DV_VERILATOR with dv/core/core.mk, which the top
# Makefile includes first.

LIST_SORT_DIR := $(DV_DIR)/tb_list_sort
LIST_SORT_BIN := $(LIST_SORT_DIR)/Vtb_list_sort
LIST_SORT_TB  := $(DV_COMMON) dv/list_sort/tb_list_sort.sv

.PHONY: test-list-sort

$(LIST_SORT_BIN): $(LIST_SORT_TB) $(DV_RTL_DEPS) dv/common/dv.vlt dv/list_sort/list_sort.mk
	@mkdir -p $(LIST_SORT_DIR)
	@echo "tb_list_sort: building in $(LIST_SORT_DIR)"
	@$(DV_VERILATOR) $(LIST_SORT_TB) --top-module tb_list_sort --Mdir $(LIST_SORT_DIR) \
	  > $(LIST_SORT_DIR)/build.log 2>&1 || { tail -n 40 $(LIST_SORT_DIR)/build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(LIST_SORT_DIR)/build.log || { rm -f $@; exit 1; }

test-list-sort: $(LIST_SORT_BIN)
	@log=$(LIST_SORT_DIR)/test.log; \
	if $(LIST_SORT_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) > $$log 2>&1 && \
	   grep -q '^tb_list_sort: PASS' $$log; then \
	  grep '^tb_list_sort:' $$log; \
	else \
	  echo "tb_list_sort: FAILED, see $$log"; grep -m 3 'FAIL' $$log || tail -n 5 $$log; exit 1; \
	fi
