/* =============================================================================
 * frer_model.c : sequential FRER reference model of the FRER unit testbench
 * ============================================================================= */

#include "../frer/frer_model.c"
