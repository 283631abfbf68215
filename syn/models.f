syn/fakeram_models.sv
