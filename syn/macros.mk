# =============================================================================
# macros.mk : ASAP7 RAM macros used by the RAM wrappers
# =============================================================================

KIN_MACROS := \
    fakeram7_256x256 \
    fakeram7_256x32 \
    fakeram7_256x34 \
    fakeram7_64x256 \
    fakeram7_2048x39 \
    fakeram7_128x64 \
    fakeram7_64x21 \
    fakeram7_64x25 \
    fakeram7_64x28 \
    fakeregfile_128x64 \
    fakeregfile_64x64 \
    fakeregfile_32x46
