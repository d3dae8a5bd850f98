# Memory macros that the RAM wrappers can choose
KD_MACROS := fakeram_32x46 fakeram7_128x64 fakeram7_256x32 fakeram_256x64 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
