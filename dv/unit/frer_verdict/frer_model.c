/* =============================================================================
 * frer_model.c : sequential FRER reference model of the FRER unit testbench
 * ============================================================================= */

#include "../frer_beside/frer_model.c"
