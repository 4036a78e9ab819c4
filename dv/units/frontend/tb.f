rtl/fx_pkg.sv
rtl/fx_ram_sp.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
rtl/fx_frontend_csr.sv
rtl/fx_frontend_fetch.sv
rtl/fx_frontend_decode.sv
rtl/fx_frontend_cpl.sv
rtl/fx_frontend.sv
dv/checkers/fx_frontend_checker.sv
dv/units/frontend/tb_fx_frontend_if.sv
dv/units/frontend/tb_fx_frontend_pkg.sv
dv/units/frontend/tb_fx_frontend.sv
