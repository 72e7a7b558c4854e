// ============================================================================
// model.f : reference model C sources
// ============================================================================

dv/model/cm_model.c
dv/model/cm_model_engine.c
dv/model/cm_model_bank.c
dv/model/cm_model_regs.c
dv/model/cm_model_wave.c
dv/model/cm_model_msr.c
dv/model/cm_model_tof.c
dv/model/cm_model_gain.c
dv/model/cm_model_class.c
dv/model/cm_model_front.c
