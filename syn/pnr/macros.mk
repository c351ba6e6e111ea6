# every macro that the RAM wrappers can map to
SRAM_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram_256x128 fakeram_256x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SRAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
