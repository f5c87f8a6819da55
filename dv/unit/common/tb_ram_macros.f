+define+SYNTHESIS
asap7_macro_models.sv
-F tb_ram.f
