# ============================================================================
# runtime.mk : compiler cache for the Verilator runtime objects
# ============================================================================

# Read by the make of each Verilator build after its own makefile
$(VK_GLOBAL_OBJS): OBJCACHE := ccache
