# ============================================================================
# formal.mk : SymbiYosys proofs and covers
# ============================================================================

# Every task of every dv/formal/*.sby file runs in build/formal/<file>.<task>
# and writes <file>.<task>.result with its status and the seconds taken. A
# task passes when SymbiYosys reports PASS. A timeout, an error or an
# undecided proof fails it. Tasks named in dv/formal/xfail.list are known
# failures, printed but not counted.
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_FILES   := $(wildcard dv/formal/*.sby)
FORMAL_XFAIL   := $(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' dv/formal/xfail.list 2>/dev/null)

# Task names are the first word of each line of the [tasks] section
formal_tasks = $(shell awk '/^\[/ { inside = ($$0 == "[tasks]"); next } \
                 inside && NF && !/^\#/ { print $$1 }' $(1))

FORMAL_RUNS    := $(foreach file,$(FORMAL_FILES),$(addprefix $(basename $(notdir $(file))).,\
                    $(call formal_tasks,$(file))))
FORMAL_INPUTS  := $(wildcard rtl/*.sv dv/formal/*.sv)

.PHONY: formal formal-runs

formal:
	@[ -n "$(strip $(FORMAL_RUNS))" ] || { echo "formal: no task in dv/formal/*.sby"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) formal-runs
	@passed=0; failed=0; known=0; \
	for run in $(FORMAL_RUNS); do \
	  IFS='|' read -r status seconds < $(FORMAL_DIR)/$$run.result; \
	  case " $(FORMAL_XFAIL) " in *" $$run "*) xfail=1 ;; *) xfail=0 ;; esac; \
	  if [ "$$status" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    if [ $$xfail = 1 ]; then note="  listed as xfail, drop the mark"; else note=""; fi; \
	    printf '  PASS   %-28s %5s s%s\n' $$run $$seconds "$$note"; \
	  elif [ $$xfail = 1 ]; then \
	    known=$$((known + 1)); \
	    printf '  XFAIL  %-28s %5s s  %s\n' $$run $$seconds "$$status"; \
	  else \
	    failed=$$((failed + 1)); \
	    printf '  FAIL   %-28s %5s s  %s, see $(FORMAL_DIR)/%s.log\n' $$run $$seconds "$$status" $$run; \
	  fi; \
	done; \
	if [ $$known -ne 0 ]; then echo "formal: $$known known failures (xfail) not counted below"; fi; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-runs: $(FORMAL_RUNS:%=$(FORMAL_DIR)/%.result)

# $(FORMAL_DIR)/<file>.<task>.result
$(FORMAL_DIR)/%.result: $(FORMAL_INPUTS) $(FORMAL_FILES)
	@mkdir -p $(@D)
	@run=$*; file=dv/formal/$${run%%.*}.sby; task=$${run#*.}; \
	start=$$(date +%s); rc=0; \
	timeout -k 10 $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$run $$file $$task \
	  > $(FORMAL_DIR)/$$run.log 2>&1 || rc=$$?; \
	status=$$(awk '{ print $$1; exit }' $(FORMAL_DIR)/$$run/status 2>/dev/null || true); \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then status=TIMEOUT; fi; \
	echo "$${status:-ERROR}|$$(( $$(date +%s) - start ))" > $@
