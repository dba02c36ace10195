tcl syn/synth.tcl
