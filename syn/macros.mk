# Memory macros instantiated by the RAM wrapper
TY_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64

# Simulation models of the macros, read as black boxes by the elaboration check, and the behaviour
# they share
TY_MACRO_MODELS = rtl/common/models/ty_fakeram_model.sv rtl/common/models/ty_fakeregfile_model.sv \
  $(foreach macro,$(TY_MACROS),rtl/common/models/$(macro).sv)
