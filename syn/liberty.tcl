# Slow-corner (RVT, SS) standard cells and the SRAM macros
set lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE SEQ} {
  foreach file [glob $lib/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
foreach macro {fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeram7_128x64} {
  read_liberty $lib/$macro.lib
}
