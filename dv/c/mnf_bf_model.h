/* Bit-flipping decoder reference model and codeword source */
#ifndef MNF_BF_MODEL_H
#define MNF_BF_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MNF_BF_SLOTS 16

int mnf_bf_model_init(int seed);
int mnf_bf_model_build(int slot, double rber, int error_count, int crc_fault);
void mnf_bf_model_word(int slot, int word, svBitVecVal *data);
void mnf_bf_model_decode(int slot, int max_iter, int crc_en, int *pass, int *synz, int *iter,
                         int *flips, int *crcok);
void mnf_bf_model_decided(int slot, int word, svBitVecVal *data);
int mnf_bf_model_corrected(int slot);
int mnf_bf_model_add_checks(int slot, int count);
int mnf_bf_model_level(int slot);
void mnf_bf_model_load(int slot, int word, const svBitVecVal *data);

#ifdef __cplusplus
}
#endif

#endif
