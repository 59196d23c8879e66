rtl/macros/fakeram7_64x256.v
rtl/macros/fakeregfile_64x64.v
