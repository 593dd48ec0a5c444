// ============================================================================
// sim_models.f  Macro models, simulation only
// ============================================================================
macros/fakeram_256x128.sv
macros/fakeram7_2048x39.sv
