// Tracking model with C linkage

// The shared header declares the tracking functions outside its extern "C"
// block, so the model is compiled here inside one to match the DPI imports.
extern "C" {
#include "snp_model_trk.c"
}
