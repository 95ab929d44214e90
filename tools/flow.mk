# ============================================================================
# flow.mk : command lines of the simulator and synthesis
# ============================================================================

# ============================================================================
# Simulator
# ============================================================================

SIM_TOOL    := poppy

# $(call SIM_BUILD,list,top)
# Elaborates and compiles the DPI-C sources without running, so a build error
# can be told apart from a failing test.
SIM_BUILD    = poppy sim --lint-only -f $(1) --top $(2)

# $(call SIM_RUN,list,top,seed,random-init module,plusargs)
# The random start state covers every instance of the module and all below it.
SIM_RUN      = poppy sim -f $(1) --top $(2) --seed $(3) \
               $(if $(4),--two-state=random:$(3) --two-state-module $(4)) $(5)

# ============================================================================
# Elaboration check (synthesis front end)
# ============================================================================

ELAB_TOOL   := gatesyn

# $(call ELAB_RUN,list,top)
ELAB_RUN     = gatesyn lint --top $(2) --rules chip --no-latches \
               $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(1)

# Warnings count as findings too, because a latch inferred from always_comb is
# first reported as a warning.
ELAB_FINDING := ^(Warning|ERROR):

# ============================================================================
# Versions
# ============================================================================

FLOW_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version
