# SYNTHESIS
# make synth builds dky_top at full size at the ASAP7 slow corner into $(BUILD_DIR)/synth
SYNTH_DIR = $(or $(BUILD_DIR),build)/synth
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CORNER_LIBS = AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS = fakeram7_2048x39 fakeram7_256x32
SYNTH ?= gatesyn
SYNTH_THREADS ?= 4
SYNTH_EFFORT ?= 2
SYNTH_MEM_MAX_BITS ?= 4096

# Cells barred as in the layout platform, but for the ICG that the clock gate wrapper instantiates
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF*

SYNTH_ENV = SYNTH_OUT=$(SYNTH_DIR) SYNTH_TOP=dky_top SYNTH_SDC=syn/dky.sdc \
  SYNTH_LISTS="rtl/dky_rtl.f rtl/build_default.f" \
  SYNTH_LIBS="$(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS))" \
  SYNTH_MACRO_LIBS="$(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)" \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
  SYNTH_MEM_MAX_BITS=$(SYNTH_MEM_MAX_BITS)

.PHONY: synth
synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	$(SYNTH_ENV) $(SYNTH) tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt
	@echo; cat $(SYNTH_DIR)/units.txt
	@echo; grep -h 'FLOW-040' $(SYNTH_DIR)/synth.log
