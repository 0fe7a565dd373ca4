# Elaboration checks run by make elab after each read_slang --no-proc
hierarchy -check -top sn_top

# Processes without constant folding or cleanup
# The netlist stays as read, so the checks below see every cell the RTL
# describes. opt_expr and opt_clean took a third of the run and can only
# remove cells, never add a problem.
tribuf
proc -noopt
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat

# Loops and drivers
# check copies a cell's whole port for every arc it follows, so a cell of
# width W costs W squared. The tile buffers of sn_tmx and sn_tmx_dot give
# muxes of 8,192 bits, which took most of the run. We cut muxes and demuxes
# into slices of at most 64 bits with the same arcs first.
demuxmap
techmap -map syn/elab_slice.v t:$mux t:$bwmux %u r:WIDTH>64 %i
check -assert

hier:
# Loops across modules, for the reads that keep the hierarchy
# check stops at instance boundaries. We keep in each module only the logic
# on paths between its ports and the ports of its instances, without going
# through a flop, then flatten that and check it again. Loops inside a module
# were found above, and the deleted cells leave undriven nets that setundef
# ties off.
select -set from_ports i:* c:* t:$* %d %co1 c:* %d
select -set to_ports o:* c:* t:$* %d %ci1 c:* %d
select -set fwd @from_ports %co*:-$dff,$adff,$sdff,$dffe,$adffe,$sdffe,$sdffce,$dffsr,$dffsre,$aldff,$aldffe,$ff
select -set bwd @to_ports %ci*:-$dff,$adff,$sdff,$dffe,$adffe,$sdffe,$sdffce,$dffsr,$dffsre,$aldff,$aldffe,$ff
delete t:$* @fwd @bwd %i %d
flatten
select -assert-none t:sn_*
setundef -undriven -zero
check -assert
