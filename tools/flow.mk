# Flow tool commands: elaboration check, synthesis and layout

MACRO_MODELS := $(wildcard rtl/ram/models/*.sv)
ELAB_OURS := $(foreach model,$(MACRO_MODELS),--ours $(model))
BUILD_PARAMS_full :=
BUILD_PARAMS_noput := -G PUT_EN=0
BUILD_PARAMS_noido := -G IDO_EN=0
BUILD_PARAMS_onetable := -G TABLES=1
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_DIR := build/syn

.PHONY: elab synth

# Refuse latches, loops and undriven or multiply driven nets in every build
elab: $(foreach build,$(BUILDS),elab-$(build))

elab-%:
	@echo "elab: build $*"
	gatesyn lint --top ukv_top --rules chip --no-latches $(ELAB_OURS) $(BUILD_PARAMS_$*) -f rtl/ukv.f

# Synthesize the full build at the slow corner
ASAP7_VT := RVT
SYN_LIBS := $(foreach group,AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
  OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz SEQ_$(ASAP7_VT)_SS_nldm_220123.lib \
  SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(group))
MACRO_LIBS := $(foreach macro,$(basename $(notdir $(MACRO_MODELS))),$(ASAP7_LIB_DIR)/$(macro).lib)

synth:
	mkdir -p $(SYN_DIR)
	gatesyn --top ukv_top $(foreach lib,$(SYN_LIBS) $(MACRO_LIBS),--lib $(lib)) \
	  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	  --sdc syn/ukv_top.sdc --threads $$(nproc) --same-polarity \
	  -o $(SYN_DIR)/ukv_top.v -f rtl/ukv.f 2>&1 | tee $(SYN_DIR)/synth.log
