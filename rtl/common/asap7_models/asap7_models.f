rtl/common/asap7_models/okr_fakeram_model.sv
rtl/common/asap7_models/okr_fakeregfile_model.sv
rtl/common/asap7_models/fakeram7_64x256.sv
rtl/common/asap7_models/fakeram7_128x64.sv
rtl/common/asap7_models/fakeram7_256x32.sv
rtl/common/asap7_models/fakeregfile_64x64.sv
rtl/common/asap7_models/fakeregfile_128x64.sv
