# ============================================================================
# formal.mk : SymbiYosys proofs and the faults that must break them
# ============================================================================

# Proofs and their settings are listed in dv/formal/run.sh, and FORMAL_PROOFS
# picks some of them. Each proof has FORMAL_TIMEOUT seconds, and a time-out,
# an error or an undecided proof fails make formal.
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_TIMEOUT ?= 240
FORMAL_PROOFS  ?=
FORMAL_FAULTS  ?=

.PHONY: formal formal-faults

formal:
	@FORMAL_BUILD=$(FORMAL_BUILD) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) dv/formal/run.sh proofs $(FORMAL_PROOFS)

# Each row of dv/formal/faults.tsv is applied to a copy of rtl/ and must make
# its proof fail with a counterexample
formal-faults:
	@FORMAL_BUILD=$(FORMAL_BUILD) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) dv/formal/run.sh faults $(FORMAL_FAULTS)
