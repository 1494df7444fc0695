source [file join $::env(DRN_ROOT) syn port_clock.tcl]
drn_port_constraints
