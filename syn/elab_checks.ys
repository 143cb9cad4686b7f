# Latches, undriven and multiply driven nets, loops inside a module
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_*
check -assert

# Keep only the logic between ports: registers, synchronous RAM reads and the RAM macros are cut
cutpoint -noscopeinfo t:$*dff*
cutpoint -noscopeinfo t:$memrd_v2 r:CLK_ENABLE=1 %i
delete t:$memwr_v2 t:$meminit_v2
cutpoint -noscopeinfo t:fakeram7_* t:fakeregfile_*
select -assert-none t:$*dff* t:fakeram7_* t:fakeregfile_*
opt_clean
