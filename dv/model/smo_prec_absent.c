/* Stand-in for smo_prec_model.c in the uplink build's testbench, which never models a precoding job */
#include <stdio.h>
#include <stdlib.h>

void smo_prec_model_install(int on) {
  if (on) {
    fprintf(stderr, "ERROR: the precoding model is not linked into this build (dv/model/smo_prec_model.c)\n");
    abort();
  }
}
