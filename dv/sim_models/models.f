dv/sim_models/fakeregfile_64x64.v
