syn/models/fakeram7_256x32.v
syn/models/fakeregfile_32x46.v
syn/models/fakeregfile_64x64.v
