+incdir+rtl/include
+incdir+rtl/ls
rtl/pilot/fi_pilot.v
