# Formal proofs and equivalence checks (dv/formal; the test plan, "Formal").
#   make formal  SymbiYosys proofs. The common cells import no configuration package, so they
#                are proved once; pip_vrf_arb and pip_wb are proved per configuration in CONFIG.
#                Prints one line per proof; a failed, undecided or timed-out proof fails.
#   make eqy     eqy equivalence of pip_lzc, pip_popcount and pip_fma_csa with their version at
#                EQY_BASE (a commit, default the one before their restructuring; needs the
#                repository's history) at the parameter sets below. Not part of make formal.
# Output in $(BUILD)/formal/ and $(BUILD)/eqy/.

FV_DIR = $(BUILD)/formal
FV_COMMON := arb_rr arb_age fifo skid credit_cnt
FV_RUNS = $(FV_COMMON:%=formal-%) $(CONFIG:%=formal-vrf_arb-%) $(CONFIG:%=formal-wb-%)

# $(1): proof file in dv/formal without .sby, $(2): task (empty: every task of the file).
# sby runs in dv/formal (the proof files name their sources from there); its exit status is
# non-zero for FAIL, UNKNOWN, TIMEOUT and ERROR.
# Each run has a folder of its own: the tasks of one proof file run as separate make jobs, and
# sby keeps one status database per prefix folder, which concurrent runs must not share.
FV_RUN = mkdir -p $(FV_DIR)/$(1)$(if $(2),_$(2)) && \
  log=$(abspath $(FV_DIR))/$(1)$(if $(2),_$(2)).log && \
  tmp=$$(mktemp -d /tmp/pip.XXXXXX) && trap 'rm -rf "$$tmp"' EXIT && \
  if (cd dv/formal && TMPDIR=$$tmp TERM=xterm \
    sby -f --prefix $(abspath $(FV_DIR))/$(1)$(if $(2),_$(2))/$(1) $(1).sby $(2)) > $$log \
    2>&1; then \
    awk '{ n = $$3; sub(/.*\//, "", n); sub(/\]$$/, "", n) } \
      /Elapsed clock time/ { t[n] = $$NF; gsub(/[()]/, "", t[n]) } \
      /successful proof by k-induction/ { m[n] = "k-induction" } \
      /DONE \(PASS/ { print "formal " n ": PASS, " (n in m ? m[n] : "bounded"), t[n] " s" }' \
      OFS=', ' $$log; \
  else \
    grep -E 'DONE|failed assertion|ERROR|[Ee]rror' $$log | head -20; \
    echo "formal $(1) $(2): proof failed or undecided ($$log)"; exit 1; fi

.PHONY: formal eqy $(FV_RUNS)

formal: $(FV_RUNS)

$(FV_COMMON:%=formal-%): formal-%:
	@$(call FV_RUN,$*,)

$(CONFIG:%=formal-vrf_arb-%): formal-vrf_arb-%:
	@$(call FV_RUN,vrf_arb,$*)

$(CONFIG:%=formal-wb-%): formal-wb-%:
	@$(call FV_RUN,wb,$*)

# Equivalence runs: <file>:<module>:<parameters, comma separated>. The sets are the ones the
# design instantiates (both configurations) and small odd ones.
EQY_BASE ?= b90e3eb
EQY_DIR = $(BUILD)/eqy
EQY_SETS := \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=512,TRAILING=1 \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=128,TRAILING=1 \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=64,TRAILING=1 \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=64,TRAILING=0 \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=24,TRAILING=1 \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=8,TRAILING=1 \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=5,TRAILING=0 \
  rtl/common/pip_lzc.sv:pip_lzc:WIDTH=1,TRAILING=0 \
  rtl/common/pip_popcount.sv:pip_popcount:WIDTH=64 \
  rtl/common/pip_popcount.sv:pip_popcount:WIDTH=16 \
  rtl/common/pip_popcount.sv:pip_popcount:WIDTH=13 \
  rtl/common/pip_popcount.sv:pip_popcount:WIDTH=8 \
  rtl/common/pip_popcount.sv:pip_popcount:WIDTH=5 \
  rtl/common/pip_popcount.sv:pip_popcount:WIDTH=4 \
  rtl/common/pip_popcount.sv:pip_popcount:WIDTH=1 \
  rtl/cluster/pip_fma_csa.sv:pip_fma_csa:WIDTH=108,NIN=28,NOUT=4 \
  rtl/cluster/pip_fma_csa.sv:pip_fma_csa:WIDTH=108,NIN=4,NOUT=2 \
  rtl/cluster/pip_fma_csa.sv:pip_fma_csa:WIDTH=50,NIN=14,NOUT=4 \
  rtl/cluster/pip_fma_csa.sv:pip_fma_csa:WIDTH=50,NIN=4,NOUT=2 \
  rtl/cluster/pip_fma_csa.sv:pip_fma_csa:WIDTH=8,NIN=7,NOUT=2 \
  rtl/cluster/pip_fma_csa.sv:pip_fma_csa:WIDTH=8,NIN=2,NOUT=2

eqy:
	@mkdir -p $(EQY_DIR)/gold
	@for f in $(sort $(foreach s,$(EQY_SETS),$(word 1,$(subst :, ,$(s))))); do \
	  git show $(EQY_BASE):$$f > $(EQY_DIR)/gold/$$(basename $$f) || \
	    { echo "eqy: no $$f at $(EQY_BASE) (repository history needed)"; exit 1; }; done
	@tmp=$$(mktemp -d /tmp/pip.XXXXXX) && trap 'rm -rf "$$tmp"' EXIT && \
	for s in $(EQY_SETS); do \
	  f=$${s%%:*}; r=$${s#*:}; top=$${r%%:*}; p=$${r#*:}; n=$${top}_$$(echo $$p | tr ',=' '_-'); \
	  sed -e "s|@GOLD@|$(EQY_DIR)/gold/$$(basename $$f)|" -e "s|@GATE@|$$f|" -e "s|@TOP@|$$top|g" \
	    -e "s|@PARAMS@|$$(echo ,$$p | sed 's/,/ -G /g')|" dv/formal/cell.eqy > $(EQY_DIR)/$$n.eqy; \
	  if TMPDIR=$$tmp TERM=xterm eqy -f -d $(EQY_DIR)/$$n $(EQY_DIR)/$$n.eqy \
	    > $(EQY_DIR)/$$n.log 2>&1 && grep -q 'Successfully proved designs equivalent' $(EQY_DIR)/$$n.log; then \
	    echo "eqy $$top $$p: equivalent to $(EQY_BASE)"; \
	  else echo "eqy $$top $$p: not proved equivalent ($(EQY_DIR)/$$n.log)"; exit 1; fi; \
	done
