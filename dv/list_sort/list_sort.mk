# ============================================================================
# list_sort.mk : selection network and list unit tests
# ============================================================================

LIST_SORT_DIR := $(DV_DIR)/tb_list_sort
LIST_SORT_BIN := $(LIST_SORT_DIR)/Vtb_list_sort
LIST_DIR      := $(DV_DIR)/tb_list
LIST_BIN      := $(LIST_DIR)/Vtb_list
LIST_BENCHES  := tb_list_sort tb_list

.PHONY: test-list-sort

$(LIST_SORT_BIN): dv/list_sort/tb_list_sort.sv $(DV_RTL_DEPS) dv/list_sort/list_sort.mk
	$(call dv_build,tb_list_sort,$(DV_COMMON) $<)

$(LIST_BIN): dv/list_sort/tb_list.sv $(DV_RTL_DEPS) dv/list_sort/list_sort.mk
	$(call dv_build,tb_list,$(DV_COMMON) $<)

# Both benches run, and either one failing fails the target. LIST_BENCHES
# can name one of them, which is then the only one built.
test-list-sort: $(foreach bench,$(LIST_BENCHES),$(DV_DIR)/$(bench)/V$(bench))
	@failed=0; \
	for bench in $(LIST_BENCHES); do \
	  $(call dv_run,$$bench,$(DV_DIR)/$$bench/V$$bench $(DV_RUN),$(DV_DIR)/$$bench/test.log) || failed=1; \
	done; \
	[ $$failed -eq 0 ]
