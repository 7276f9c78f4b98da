yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*]
if {[llength $cell_libs] != 5} {
  error "expected 5 slow-corner cell libraries, found [llength $cell_libs]"
}
set seq_lib [lsearch -inline $cell_libs *SEQ*]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# SOURCES
foreach macro [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib] {
  read_liberty -lib $macro
}
read_slang -D SYNTHESIS -D OKR_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  -f rtl/okr_common.f -f rtl/okr_router.f --top okr_router \
  -G Build=$::env(OKR_BUILD_PARAM) -G NumRows=2 -G NumCols=2

# MAPPING
# The netlist is only simulated, so ABC runs its default script once per module instead
# of the flow's timing-driven one, which takes hours on the router.
synth -top okr_router -noabc
dfflibmap -liberty $seq_lib {*}$dont_use

# Synth leaves some bits as undefined constants, among them record fields that are assigned
# only in the reset branch, and Verilator would randomize them. Tie them to 0, as the flow's
# own synthesis does.
setundef -zero

set abc_libs {}
foreach lib $cell_libs {
  lappend abc_libs -liberty $lib
}
abc {*}$abc_libs {*}$dont_use
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
check
tee -o $::env(OKR_GLS_OUT).stat stat
write_verilog -noattr -noexpr -nohex -nodec $::env(OKR_GLS_OUT)
