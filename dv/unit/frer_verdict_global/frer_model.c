/* =============================================================================
 * frer_model.c : sequential FRER reference model, GLOBAL_TMO writes variant
 * ============================================================================= */

#include "../frer/frer_model.c"
