rtl/mem/macros/fakeram_512x8.sv
