rtl/pkg/hce_pkg.sv
