-f rtl/mly.f
syn/macro_models.sv
-D SYNTHESIS
-D MLY_ASAP7_MACROS
--keep-hierarchy
-Werror=empty-input-connection
-Werror=unconnected-input-port
--blackboxed-module fakeram7_2048x39
--blackboxed-module fakeram7_256x256
--blackboxed-module fakeram7_256x32
--blackboxed-module fakeram7_128x64
--blackboxed-module fakeram7_64x256
--blackboxed-module fakeregfile_32x46
--blackboxed-module fakeregfile_64x64
--blackboxed-module fakeregfile_128x64
