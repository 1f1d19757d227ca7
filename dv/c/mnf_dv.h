/* DPI functions of the testbench codeword reference */
#ifndef MNF_DV_H
#define MNF_DV_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

int mnf_dv_init(void);
void mnf_dv_encode(const unsigned char *info, unsigned char *cw);
int mnf_dv_syndrome_weight(const unsigned char *cw);
void mnf_dv_scramble(int row, int cw_index, const unsigned char *in, unsigned char *out);
int mnf_dv_sector_crc(const unsigned char *cw, int sector);
void mnf_dv_fill_crc(unsigned char *cw);
int mnf_dv_crc_errors(const unsigned char *cw);
int mnf_dv_crc32(const unsigned char *data, int length);
void mnf_dv_build_codeword(const unsigned char *info, int fill_crc, int scramble, int row,
                           int cw_index, unsigned char *out);
int mnf_dv_bf_decode(const unsigned char *cw, int max_iter, int crc_en, unsigned char *decided, int *iter,
                     int *flips, int *synz, int *crcok);
void mnf_dv_chk_word(int decoder, int word, int written, const svBitVecVal *data);
int mnf_dv_chk_distance(int decoder);
void mnf_dv_synd_word(int column, const svBitVecVal *data);
int mnf_dv_synd_weight(void);

#ifdef __cplusplus
}
#endif

#endif
