fakeram7_64x21.v
fakeram7_64x25.v
fakeram7_64x28.v
fakeram7_64x256.v
fakeram7_128x64.v
fakeram7_256x32.v
fakeram7_256x34.v
fakeram7_256x256.v
fakeram7_2048x39.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
