-f rtl/eb.f
rtl/models/fakeram7_256x256.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_2048x39.v
rtl/models/fakeregfile_128x64.v
