# Input ports whose min delay is given from the ideal clock edge need long
# hold buffer chains to flops behind the tree, and the plain repair gives up
# on ends whose inputs also feed setup-critical logic. Let hold take setup
# slack here, so that the repairs after global routing win setup back on
# wire estimates closer to the final ones.
#
# The repair may add buffers up to half the cell count. At the default fifth
# smo_seq, whose registers are mostly short hops between its own stages, ran
# out of buffers with some 10,000 ends still short of hold.
repair_timing -hold -allow_setup_violations -hold_margin 0 -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
