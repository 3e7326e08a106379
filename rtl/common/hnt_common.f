../hnt_pkg.sv
-F hnt_wrappers.f
