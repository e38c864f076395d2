# Counter SRAM cut out to ports, registers exposed for the miter
hierarchy -top dnb_hc_counters
proc
expose -evert dnb_hc_counters/u_ram
expose -dff dnb_hc_counters/*
