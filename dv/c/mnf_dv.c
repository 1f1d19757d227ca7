/* Codeword reference for the testbench: LDPC encode and syndrome, scrambler, CRC */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "mnf_ldpc_tables.h"
#include "mnf_bf_model.h"
#include "mnf_dv.h"

#define CW_BYTES     4608
#define INFO_BYTES   4224
#define WORD_BYTES   32
#define PAR_COLS     (LDPC_COLS - LDPC_INFO_COLS)
#define NBITS        (LDPC_ROWS * LDPC_CIRC)
#define NLIMBS       (NBITS / 64)

typedef struct {
  uint64_t w[4];
} word256;

/* Inverse of the parity part, one row of NBITS bits per syndrome bit */
static uint64_t *parity_inverse;
static int ready;

static word256 load_word(const unsigned char *bytes) {
  word256 x;
  memcpy(x.w, bytes, WORD_BYTES);
  return x;
}

static void store_word(unsigned char *bytes, const word256 *x) {
  memcpy(bytes, x->w, WORD_BYTES);
}

/* Bit k of the result is bit (k + s) mod 256 of x */
static word256 rotr(const word256 *x, int s) {
  word256 out;
  int q = s / 64;
  int r = s % 64;
  for (int w = 0; w < 4; w++) {
    uint64_t low = x->w[(w + q) % 4] >> r;
    uint64_t high = r ? x->w[(w + q + 1) % 4] << (64 - r) : 0;
    out.w[w] = low | high;
  }
  return out;
}

static int entry_valid(uint16_t e) { return (e >> 12) & 1; }
static int entry_row(uint16_t e) { return (e >> 8) & 0xf; }
static int entry_shift(uint16_t e) { return e & 0xff; }

/* Syndrome of the first ncols base columns of cw, twelve 256-bit rows */
static void partial_syndrome(const unsigned char *cw, int ncols, word256 *syn) {
  memset(syn, 0, sizeof(word256) * LDPC_ROWS);
  for (int j = 0; j < ncols; j++) {
    word256 x = load_word(cw + WORD_BYTES * j);
    for (int e = 0; e < 4; e++) {
      uint16_t entry = LDPC_COL[j][e];
      if (!entry_valid(entry)) continue;
      word256 rotated = rotr(&x, entry_shift(entry));
      for (int w = 0; w < 4; w++) syn[entry_row(entry)].w[w] ^= rotated.w[w];
    }
  }
}

/* Parity inverse by Gauss-Jordan */

static int build_inverse(void) {
  int limbs = 2 * NLIMBS;
  uint64_t *m = (uint64_t *)calloc((size_t)NBITS * limbs, sizeof(uint64_t));
  if (!m) return -1;

  /* x_j bit i feeds syndrome bit (i - s) mod 256 of row r */
  for (int c = 0; c < PAR_COLS; c++) {
    for (int e = 0; e < 4; e++) {
      uint16_t entry = LDPC_COL[LDPC_INFO_COLS + c][e];
      if (!entry_valid(entry)) continue;
      int r = entry_row(entry);
      int s = entry_shift(entry);
      for (int i = 0; i < LDPC_CIRC; i++) {
        int row = r * LDPC_CIRC + ((i - s + LDPC_CIRC) % LDPC_CIRC);
        int col = c * LDPC_CIRC + i;
        m[(size_t)row * limbs + col / 64] ^= 1ull << (col % 64);
      }
    }
  }
  for (int row = 0; row < NBITS; row++)
    m[(size_t)row * limbs + NLIMBS + row / 64] |= 1ull << (row % 64);

  for (int col = 0; col < NBITS; col++) {
    int pivot = -1;
    uint64_t mask = 1ull << (col % 64);
    for (int row = col; row < NBITS; row++) {
      if (m[(size_t)row * limbs + col / 64] & mask) {
        pivot = row;
        break;
      }
    }
    if (pivot < 0) {
      free(m);
      return -1;
    }
    if (pivot != col) {
      uint64_t *a = m + (size_t)pivot * limbs;
      uint64_t *b = m + (size_t)col * limbs;
      for (int l = 0; l < limbs; l++) {
        uint64_t t = a[l];
        a[l] = b[l];
        b[l] = t;
      }
    }
    uint64_t *p = m + (size_t)col * limbs;
    for (int row = 0; row < NBITS; row++) {
      if (row == col) continue;
      uint64_t *q = m + (size_t)row * limbs;
      if (!(q[col / 64] & mask)) continue;
      for (int l = col / 64; l < limbs; l++) q[l] ^= p[l];
    }
  }

  parity_inverse = (uint64_t *)malloc((size_t)NBITS * NLIMBS * sizeof(uint64_t));
  if (!parity_inverse) {
    free(m);
    return -1;
  }
  for (int row = 0; row < NBITS; row++)
    memcpy(parity_inverse + (size_t)row * NLIMBS, m + (size_t)row * limbs + NLIMBS,
           NLIMBS * sizeof(uint64_t));
  free(m);
  return 0;
}

int mnf_dv_init(void) {
  if (ready) return 0;
  for (int j = 0; j < LDPC_COLS; j++) {
    int weight = 0;
    for (int e = 0; e < 4; e++) weight += entry_valid(LDPC_COL[j][e]);
    if (weight != (j < LDPC_INFO_COLS ? 4 : 3)) {
      fprintf(stderr, "mnf_dv: column %d has weight %d\n", j, weight);
      return -1;
    }
  }
  if (build_inverse() != 0) {
    fprintf(stderr, "mnf_dv: parity part is singular\n");
    return -1;
  }
  if (mnf_bf_model_init(0) != 0) {
    fprintf(stderr, "mnf_dv: decoder model failed its self-check\n");
    return -1;
  }
  ready = 1;
  return 0;
}

/* Encoder and syndrome */

void mnf_dv_encode(const unsigned char *info, unsigned char *cw) {
  word256 syn[LDPC_ROWS];
  uint64_t s[NLIMBS];
  uint64_t p[NLIMBS];

  if (!ready && mnf_dv_init() != 0) abort();
  memmove(cw, info, INFO_BYTES);
  partial_syndrome(cw, LDPC_INFO_COLS, syn);
  for (int r = 0; r < LDPC_ROWS; r++) memcpy(s + 4 * r, syn[r].w, WORD_BYTES);

  memset(p, 0, sizeof(p));
  for (int row = 0; row < NBITS; row++) {
    const uint64_t *inv = parity_inverse + (size_t)row * NLIMBS;
    uint64_t acc = 0;
    for (int l = 0; l < NLIMBS; l++) acc ^= inv[l] & s[l];
    if (__builtin_parityll(acc)) p[row / 64] |= 1ull << (row % 64);
  }
  for (int c = 0; c < PAR_COLS; c++) {
    word256 x;
    memcpy(x.w, p + 4 * c, WORD_BYTES);
    store_word(cw + WORD_BYTES * (LDPC_INFO_COLS + c), &x);
  }
}

int mnf_dv_syndrome_weight(const unsigned char *cw) {
  word256 syn[LDPC_ROWS];
  int weight = 0;
  partial_syndrome(cw, LDPC_COLS, syn);
  for (int r = 0; r < LDPC_ROWS; r++)
    for (int w = 0; w < 4; w++) weight += __builtin_popcountll(syn[r].w[w]);
  return weight;
}

/* Scrambler, an XOR, so it also descrambles */

void mnf_dv_scramble(int row, int cw_index, const unsigned char *in, unsigned char *out) {
  uint32_t state = ((((uint32_t)row & 0xfffff) << 2) | ((uint32_t)cw_index & 3)) ^ 0x9e3779b9u;
  for (int i = 0; i < CW_BYTES / 4; i++) {
    for (int b = 0; b < 4; b++) out[4 * i + b] = in[4 * i + b] ^ (unsigned char)(state >> (8 * b));
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
  }
}

/* Sector CRCs */

int mnf_dv_sector_crc(const unsigned char *cw, int sector) {
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, cw + 512 * sector, 512);
  crc = crc32(crc, cw + 4096 + 16 * sector, 12);
  return (int)(unsigned int)crc;
}

void mnf_dv_fill_crc(unsigned char *cw) {
  for (int sector = 0; sector < 8; sector++) {
    unsigned int crc = (unsigned int)mnf_dv_sector_crc(cw, sector);
    for (int b = 0; b < 4; b++) cw[4096 + 16 * sector + 12 + b] = (unsigned char)(crc >> (8 * b));
  }
}

int mnf_dv_crc_errors(const unsigned char *cw) {
  int errors = 0;
  for (int sector = 0; sector < 8; sector++) {
    unsigned int crc = (unsigned int)mnf_dv_sector_crc(cw, sector);
    unsigned int stored = 0;
    for (int b = 0; b < 4; b++) stored |= (unsigned int)cw[4096 + 16 * sector + 12 + b] << (8 * b);
    if (crc != stored) errors++;
  }
  return errors;
}

int mnf_dv_crc32(const unsigned char *data, int length) {
  uLong crc = crc32(0L, Z_NULL, 0);
  return (int)(unsigned int)crc32(crc, data, (uInt)length);
}

/* Whole NAND image of one codeword from its information part */

void mnf_dv_build_codeword(const unsigned char *info, int fill_crc, int scramble, int row,
                           int cw_index, unsigned char *out) {
  unsigned char plain[CW_BYTES];
  memcpy(plain, info, INFO_BYTES);
  if (fill_crc) mnf_dv_fill_crc(plain);
  mnf_dv_encode(plain, plain);
  if (scramble)
    mnf_dv_scramble(row, cw_index, plain, out);
  else
    memcpy(out, plain, CW_BYTES);
}

/* Decoder outcome from the bit-exact BF model */

#define BF_SLOT (MNF_BF_SLOTS - 1)

static void bytes_to_dpi(const unsigned char *bytes, svBitVecVal *word) {
  for (int i = 0; i < WORD_BYTES / 4; i++)
    word[i] = (svBitVecVal)bytes[4 * i] | (svBitVecVal)bytes[4 * i + 1] << 8 |
              (svBitVecVal)bytes[4 * i + 2] << 16 | (svBitVecVal)bytes[4 * i + 3] << 24;
}

static void dpi_to_bytes(const svBitVecVal *word, unsigned char *bytes) {
  for (int i = 0; i < WORD_BYTES; i++) bytes[i] = (unsigned char)(word[i / 4] >> (8 * (i % 4)));
}

int mnf_dv_bf_decode(const unsigned char *cw, int max_iter, int crc_en, unsigned char *decided, int *iter,
                     int *flips, int *synz, int *crcok) {
  svBitVecVal word[WORD_BYTES / 4];
  int pass;

  if (!ready && mnf_dv_init() != 0) abort();
  for (int j = 0; j < LDPC_COLS; j++) {
    bytes_to_dpi(cw + WORD_BYTES * j, word);
    mnf_bf_model_load(BF_SLOT, j, word);
  }
  mnf_bf_model_decode(BF_SLOT, max_iter, crc_en, &pass, synz, iter, flips, crcok);
  for (int j = 0; j < LDPC_COLS; j++) {
    mnf_bf_model_decided(BF_SLOT, j, word);
    dpi_to_bytes(word, decided + WORD_BYTES * j);
  }
  return pass;
}

/* Decoder results seen by the top checker. Only the information words are
   written back, so the decided parity cannot be seen. The one codeword with
   the written information is its encoding, and a decoder that ended on a
   zero syndrome has reached it from the received word, which takes at least
   as many flips as the two words differ in. */

static unsigned char chk_received[2][CW_BYTES];
static unsigned char chk_written[2][CW_BYTES];

void mnf_dv_chk_word(int decoder, int word, int written, const svBitVecVal *data) {
  unsigned char *image = written ? chk_written[decoder & 1] : chk_received[decoder & 1];
  if (word < 0 || word >= LDPC_COLS) return;
  dpi_to_bytes(data, image + WORD_BYTES * word);
}

int mnf_dv_chk_distance(int decoder) {
  unsigned char codeword[CW_BYTES];
  const unsigned char *received = chk_received[decoder & 1];
  int distance = 0;

  mnf_dv_encode(chk_written[decoder & 1], codeword);
  for (int i = 0; i < CW_BYTES; i++) distance += __builtin_popcount(codeword[i] ^ received[i]);
  return distance;
}

/* Full syndrome of a final decision, for the decoder checkers. The checker
   hands over all 144 columns and asks for the weight in one call sequence,
   so one scratch word serves every decoder. */

static unsigned char synd_word[CW_BYTES];

void mnf_dv_synd_word(int column, const svBitVecVal *data) {
  if (column < 0 || column >= LDPC_COLS) return;
  dpi_to_bytes(data, synd_word + WORD_BYTES * column);
}

int mnf_dv_synd_weight(void) {
  if (!ready && mnf_dv_init() != 0) abort();
  return mnf_dv_syndrome_weight(synd_word);
}
