# ============================================================================
# openocd.mk : OpenOCD access test, included by the top Makefile
# ============================================================================

ACCESS_OPENOCD_BUILD := $(BUILD)/access_openocd

.PHONY: access-openocd

access-openocd:
	dv/unit/access/openocd/run.sh $(ACCESS_OPENOCD_BUILD) \
	  $(call SIM_RUN,dv/unit/access/openocd/openocd.f,tb_access_openocd,1,,+rbb_port_file=$(ACCESS_OPENOCD_BUILD)/port)
