syn/models/fakeram7_128x64.v
syn/models/fakeram7_2048x39.v
syn/models/fakeram7_256x256.v
syn/models/fakeram7_256x32.v
syn/models/fakeram7_256x34.v
syn/models/fakeram7_64x21.v
syn/models/fakeram7_64x25.v
syn/models/fakeram7_64x256.v
syn/models/fakeram7_64x28.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/omp_fakeram_model.v
syn/models/omp_fakeregfile_model.v
