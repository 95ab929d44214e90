# ============================================================================
# flow.mk : command lines of the simulator, synthesis and layout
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
# Each run takes one thread, because tests run side by side and a run on
# several threads spent about five times the CPU time of one thread on a
# top-level test. Runs of one file list and top share a compile cache under
# SIM_CACHE, which took several runs at once without fault. The folder
# SIM_CACHE must exist, because the simulator makes only the last part of the
# cache path and otherwise runs without a cache and without a message.
SIM_CACHE   ?=
SIM_RUN      = poppy sim -f $(1) --top $(2) --seed $(3) --threads 1 --build-threads 1 \
               $(if $(SIM_CACHE),--cache $(SIM_CACHE)/$(basename $(notdir $(1)))_$(2)) \
               $(if $(4),--two-state=random:$(3) --two-state-module $(4)) $(5)

# $(call GATE_SIM_RUN,netlist,sources,top,seed)
# A netlist from X: the kit's cell models, with paths and timing checks off.
ASAP7_CELL_DIR     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS   = $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(ASAP7_CELL_DIR)/empty.v
GATE_SIM_RUN        = poppy sim -nospecify $(ASAP7_CELL_MODELS) $(1) $(2) --top $(3) --seed $(4)

# ============================================================================
# Elaboration check (synthesis front end)
# ============================================================================

ELAB_TOOL   := gatesyn

# $(call ELAB_RUN,list,top)
# Macro models (ELAB_MODELS) are read as trusted files and kept as black
# boxes, as synthesis keeps the Liberty cells.
ELAB_RUN     = gatesyn lint --top $(2) --rules chip --no-latches \
               $(addprefix --ours ,$(ELAB_MODELS)) \
               $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(1)

# Warnings count as findings too, because a latch inferred from always_comb is
# first reported as a warning.
ELAB_FINDING := ^(Warning|ERROR):

# ============================================================================
# Synthesis
# ============================================================================

SYNTH_TOOL        := gatesyn
SYNTH_THREADS     ?= $(JOBS)

# Slow corner (SS, 0.63 V, 100 C), RVT, as the platform's WC_NLDM_LIB_FILES.
# The first library sets the time unit (ps).
ASAP7_LIB_DIR     := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIB_FILES   := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                       AO_RVT_SS_nldm_211120.lib.gz \
                       INVBUF_RVT_SS_nldm_220122.lib.gz \
                       OA_RVT_SS_nldm_211120.lib.gz \
                       SEQ_RVT_SS_nldm_220123.lib \
                       SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE    := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The 1R1W register file macro, read last because its Liberty file is in ns.
# It has one corner (TT, 0.7 V), which stands in for every corner.
SYNTH_MACRO_LIBS  := $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib

# Arrays over this size are refused, because the RAM wrapper maps them to
# macros.
SYNTH_MEMORY_BITS ?= 4096

# $(call SYNTH_RUN,sources,top,sdc,clocks,out[,units])
# Writes out/<top>.v, the reports, stages/ for equivalence and summary.txt.
# With units, every module is kept as a group of cells for the cell report by
# module (cells.rpt), and the netlist is for counting only.
SYNTH_RUN          = gatesyn tools/synth.tcl top=$(2) sources="$(1)" sdc=$(3) \
                     clocks="$(4)" out=$(5) libs="$(SYNTH_LIB_FILES) $(SYNTH_MACRO_LIBS)" \
                     dont_use="$(SYNTH_DONT_USE)" memory_bits=$(SYNTH_MEMORY_BITS) \
                     threads=$(SYNTH_THREADS) hierarchy=$(or $(6),flat)

# $(call SYNTH_CELL_PATHS,cells.rpt of a units run)
# Prints "total <cells>", then "<path> <cells>" for each path of module names
# from the top, with the cells of all its instances. Exits 1 on a line of the
# report that it cannot read or on counts that do not add up.
SYNTH_CELL_PATHS   = python3 tools/cells_rpt.py $(1)

# Messages listed after a run: latches, loops, undriven nets, constraints not
# read and registers or ports without timing. The second set fails the run,
# ports without delays (SDC-006, four bits or more) included. A single port
# bit without delays is caught by the unconstrained figure of summary.txt.
SYNTH_FINDING     := \[(SV-22[67]|WIR-00[134]|SDC-00[236])\]
SYNTH_FAULT       := \[(SV-22[67]|WIR-003|SDC-00[236])\]

# ============================================================================
# Layout and equivalence
# ============================================================================

LAYOUT_TOOL       := laypnr
EQUIV_TOOL        := eqcheck

# $(call LAYOUT_RUN,config,work,netlist,sdc)
# The stock OpenROAD flow up to the final reports, with laypnr in place of
# openroad. Reports land in work/reports/asap7/<design>/base.
LAYOUT_RUN         = tools/layout.sh $(1) $(2) $(3) $(4) finish

# $(call EQUIV_RUN,work,top,netlist,stages,clock ports,sources)
# Exits 0 only when the netlist is proved equal to the RTL.
EQUIV_RUN          = tools/equiv.sh $(1) $(2) $(3) $(4) "$(5)" "$(SYNTH_LIB_FILES) $(SYNTH_MACRO_LIBS)" $(6)

# ============================================================================
# Versions
# ============================================================================

FLOW_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version
