rtl/ram/asap7/models/fakeregfile_128x64.v
rtl/ram/asap7/models/fakeregfile_32x46.v
rtl/ram/asap7/models/fakeregfile_64x64.v
