# SIMULATION VIEW
log ELAB_VIEW_BEGIN model
read_slang --keep-hierarchy --top gtm_top -f rtl/gtm.f
hierarchy -check -top gtm_top
proc
log ELAB_LATCHES_BEGIN
select -list t:$dlatch t:$adlatch t:$dlatchsr
log ELAB_LATCHES_END
flatten
check
write_rtlil /dev/stdout
log ELAB_VIEW_END model
design -reset

# ASAP7 VIEW
# The macros and the ICG cell are read as blackboxes.
log ELAB_VIEW_BEGIN asap7
read_slang --keep-hierarchy --top gtm_top -D GTM_ASAP7 -f rtl/gtm.f \
  dv/unit/ram/asap7_macros.sv dv/unit/ram/asap7_icg.sv \
  --blackboxed-module fakeram7_256x256 \
  --blackboxed-module fakeram7_64x256 \
  --blackboxed-module fakeram7_2048x39 \
  --blackboxed-module fakeram_256x128 \
  --blackboxed-module fakeram_256x64 \
  --blackboxed-module fakeram7_256x32 \
  --blackboxed-module fakeram_512x8 \
  --blackboxed-module fakeram7_64x28 \
  --blackboxed-module fakeregfile_128x64 \
  --blackboxed-module fakeregfile_64x64 \
  --blackboxed-module fakeregfile_32x46 \
  --blackboxed-module ICGx1_ASAP7_75t_R
hierarchy -check -top gtm_top
proc
log ELAB_LATCHES_BEGIN
select -list t:$dlatch t:$adlatch t:$dlatchsr
log ELAB_LATCHES_END
flatten
check
write_rtlil /dev/stdout
log ELAB_VIEW_END asap7
