# ============================================================================
# formal.mk : SymbiYosys proofs and the faults that must break them
# ============================================================================

# Proofs and their settings are listed in dv/formal/run.sh, and FORMAL_PROOFS
# picks some of them. FORMAL_JOBS proofs run side by side, half the processors
# by default. Each proof has FORMAL_TIMEOUT seconds, apart from the longer
# limits that run.sh gives, and a time-out, an error or an undecided proof
# fails make formal.
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_TIMEOUT ?= 240
FORMAL_JOBS    ?=
FORMAL_PROOFS  ?=
FORMAL_FAULTS  ?=

FORMAL_ENV     := FORMAL_BUILD=$(FORMAL_BUILD) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_SEED=$(SEED) \
                  $(if $(FORMAL_JOBS),FORMAL_JOBS=$(FORMAL_JOBS))

.PHONY: formal formal-faults

formal:
	@$(FORMAL_ENV) dv/formal/run.sh proofs $(FORMAL_PROOFS)

# Each row of dv/formal/faults.tsv is applied to a copy of rtl/ and must make
# its proof fail with a counterexample. A simulation row is applied to a copy
# of the tree, and its test must fail on its assertion. FORMAL_FAULTS=sim
# runs only those rows, which make mutants also runs.
formal-faults:
	@$(FORMAL_ENV) dv/formal/run.sh faults $(FORMAL_FAULTS)

# ----------------------------------------------------------------------------
# Equivalence of bng_chanbuf with a reference commit
# ----------------------------------------------------------------------------

# Outside CI. The rtl/ of CHANBUF_REF is taken from git into the build folder
# and eqy proves this tree's bng_chanbuf equal to it, cycle for cycle at the
# ports. The default is a commit from before the unit was split into
# bng_chanbuf_llr and bng_chanbuf_setup. A gold port left unmatched would go
# unchecked, so it fails the run like an unproved partition.
CHANBUF_REF     ?= 5fc9db84012502fede790019d5d783350d8714cd
CHANBUF_BUILD   := $(BUILD)/eqy-chanbuf
CHANBUF_JOBS    ?= 2
CHANBUF_TIMEOUT ?= 10800

.PHONY: eqy-chanbuf

eqy-chanbuf:
	@command -v eqy > /dev/null || { echo "eqy-chanbuf: eqy not found" >&2; exit 1; }
	@commit=$$(git rev-parse --verify --quiet "$(CHANBUF_REF)^{commit}") || \
	  { echo "eqy-chanbuf: $(CHANBUF_REF) is not a commit of this repository" >&2; exit 1; }; \
	out=$(abspath $(CHANBUF_BUILD)); \
	rm -rf $$out && mkdir -p $$out/reference; \
	git archive $$commit rtl | tar -x -C $$out/reference; \
	for side in gold gate; do \
	  root=$(CURDIR); \
	  if [ $$side = gold ]; then root=$$out/reference; fi; \
	  sed -e "s:^+incdir+:+incdir+$$root/:" -e "s:^rtl/:$$root/rtl/:" $$root/rtl/bng_core.f > $$out/$$side.f; \
	done; \
	cp dv/formal/chanbuf.eqy $$out/; \
	echo "eqy-chanbuf: bng_chanbuf against $$commit, log in $$out/eqy.log"; \
	cd $$out; \
	timeout -k 10 $(CHANBUF_TIMEOUT) eqy -f -j $(CHANBUF_JOBS) chanbuf.eqy > eqy.log 2>&1 || \
	  { tail -n 20 eqy.log; echo "eqy-chanbuf: FAILED, eqy ended with an error, a failed or undecided partition or the time limit" >&2; exit 1; }; \
	grep -q "Successfully proved designs equivalent" eqy.log || \
	  { echo "eqy-chanbuf: FAILED, eqy.log does not report the designs equivalent" >&2; exit 1; }; \
	unmatched=$$(awk 'FILENAME ~ /matched/ { if (!/^#/) matched[$$2] = 1; next } \
	  $$1 == "bng_chanbuf" && / P=/ && !($$2 in matched) { print $$2 }' chanbuf/matched.ids chanbuf/gold.ids); \
	[ -z "$$unmatched" ] || { echo "eqy-chanbuf: FAILED, ports not matched:" $$unmatched >&2; exit 1; }; \
	echo "eqy-chanbuf: PASS, $$(grep -c 'Proved equivalence of partition' eqy.log) partitions proved, every port matched"
