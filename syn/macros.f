syn/macros/fakeram7_2048x39.v
syn/macros/fakeram7_256x256.v
syn/macros/fakeram_256x64.v
syn/macros/fakeregfile_128x64.v
syn/macros/fakeregfile_32x46.v
syn/macros/fakeregfile_64x64.v
