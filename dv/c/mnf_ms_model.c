/* Min-sum decoder reference model and soft codeword source */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "mnf_dv.h"
#include "mnf_ldpc_tables.h"
#include "mnf_ms_model.h"

#define LANES LDPC_CIRC
#define LAYERS LDPC_ROWS
#define LAYER_ENTRIES 47
#define CW_BYTES 4608
#define WORD_BYTES 32
#define SECTORS 8
#define META_BYTE 4096
#define P_MAX 127
#define MAG_MAX 31
#define FLIPS_MAX 4095

typedef struct {
  int column;
  int shift;
} entry_t;

typedef struct {
  unsigned char sent[CW_BYTES];
  unsigned char reads[3][CW_BYTES];
  unsigned char decided[CW_BYTES];
  int table;
} slot_t;

static entry_t layer_entries[LAYERS][LAYER_ENTRIES];
static int column_rows[LDPC_COLS][4];
static int column_weight[LDPC_COLS];
static slot_t slots[MNF_MS_SLOTS];
static uint64_t rng_state;

/* Random numbers */
static uint64_t next_random(void) {
  uint64_t z;

  rng_state += 0x9e3779b97f4a7c15ull;
  z = rng_state;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double next_uniform(void) { return ((double)(next_random() >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

static int next_below(int limit) { return (int)(next_random() % (uint64_t)limit); }

static double next_gauss(void) {
  return sqrt(-2.0 * log(next_uniform())) * cos(2.0 * M_PI * next_uniform());
}

/* Bit access, bit k of word j is bit k mod 8 of byte 32j + k/8 */
static int get_bit(const unsigned char *cw, int word, int lane) {
  return (cw[WORD_BYTES * word + lane / 8] >> (lane % 8)) & 1;
}

static void put_bit(unsigned char *cw, int word, int lane, int value) {
  unsigned char mask = (unsigned char)(1u << (lane % 8));
  if (value) cw[WORD_BYTES * word + lane / 8] |= mask;
  else cw[WORD_BYTES * word + lane / 8] &= (unsigned char)~mask;
}

static int saturate(int value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

/* Layer tables, columns in ascending order within a layer */
static int load_layers(void) {
  int count[LAYERS] = {0};

  for (int j = 0; j < LDPC_COLS; j++) {
    column_weight[j] = 0;
    for (int e = 0; e < 4; e++) {
      uint16_t entry = LDPC_COL[j][e];
      int row = (entry >> 8) & 0xf;
      if (!((entry >> 12) & 1)) continue;
      if (row >= LAYERS || count[row] >= LAYER_ENTRIES) return -1;
      layer_entries[row][count[row]].column = j;
      layer_entries[row][count[row]].shift = entry & 0xff;
      count[row]++;
      column_rows[j][column_weight[j]++] = row;
    }
  }
  for (int r = 0; r < LAYERS; r++)
    if (count[r] != LAYER_ENTRIES) return -1;
  return 0;
}

int mnf_ms_model_init(int seed) {
  rng_state = 0x6d6e665f6d730000ull ^ (uint64_t)(uint32_t)seed;
  if (mnf_dv_init() != 0) return -1;
  return load_layers() ? -2 : 0;
}

/* Soft codeword source. Each bit is sent as +1 (bit 0) or -1 (bit 1) with
   Gaussian noise whose sigma gives the hard read an error rate of rber. Read 0
   is the hard read at 0, reads 1 and 2 use thresholds -delta and +delta.
   table_mode 0 gives a table that fits the channel with random magnitudes,
   1 a fully random table, 2 a hard-decision table. crc_fault sectors get one
   bit flipped after their CRC is computed, so the codeword is valid with a
   wrong CRC. Returns the number of hard read errors. */
int mnf_ms_model_build(int slot, double rber, int table_mode, int crc_fault) {
  slot_t *s = &slots[slot];
  double low = 0.0, high = 40.0, sigma, delta;
  int errors = 0;

  for (int b = 0; b < 4224; b++) s->sent[b] = (unsigned char)next_random();
  mnf_dv_fill_crc(s->sent);
  if (crc_fault > SECTORS) crc_fault = SECTORS;
  for (int done = 0; done < crc_fault;) {
    int sector = next_below(SECTORS);
    int byte;
    unsigned int stored = 0;
    for (int b = 0; b < 4; b++) stored |= (unsigned int)s->sent[META_BYTE + 16 * sector + 12 + b] << (8 * b);
    if ((unsigned int)mnf_dv_sector_crc(s->sent, sector) != stored) continue;
    byte = next_below(524);
    if (byte < 512) s->sent[512 * sector + byte] ^= (unsigned char)(1u << next_below(8));
    else s->sent[META_BYTE + 16 * sector + byte - 512] ^= (unsigned char)(1u << next_below(8));
    done++;
  }
  mnf_dv_encode(s->sent, s->sent);
  if (mnf_dv_syndrome_weight(s->sent) != 0) return -1;

  /* sigma from rber by bisection on the Gaussian tail */
  for (int step = 0; step < 200; step++) {
    double mid = 0.5 * (low + high);
    if (0.5 * erfc(mid / sqrt(2.0)) > rber) low = mid;
    else high = mid;
  }
  sigma = rber > 0.0 ? 1.0 / low : 0.0;
  delta = 0.5 * sigma;

  for (int j = 0; j < LDPC_COLS; j++) {
    for (int k = 0; k < LANES; k++) {
      int bit = get_bit(s->sent, j, k);
      double y = (bit ? -1.0 : 1.0) + sigma * next_gauss();
      put_bit(s->reads[0], j, k, y < 0.0);
      put_bit(s->reads[1], j, k, y < -delta);
      put_bit(s->reads[2], j, k, y < delta);
      errors += (y < 0.0) != bit;
    }
  }

  /* LLR table, entry i at bits 3i+2:3i, [2] sign, [1:0] magnitude */
  if (table_mode == 1) {
    s->table = (int)(next_random() & 0xffffff);
  } else {
    int strong = table_mode == 2 ? 3 : 2 + next_below(2);
    int weak = table_mode == 2 ? 3 : next_below(2);
    s->table = (int)(next_random() & 0xffffff);
    s->table &= ~((7 << 0) | (7 << 12) | (7 << 15) | (7 << 21));
    s->table |= strong << 0;
    s->table |= weak << 12;
    s->table |= (4 | weak) << 15;
    s->table |= (4 | strong) << 21;
  }
  return errors;
}

int mnf_ms_model_table(int slot) { return slots[slot].table; }

static void to_dpi(const unsigned char *bytes, svBitVecVal *data) {
  for (int k = 0; k < WORD_BYTES / 4; k++)
    data[k] = (svBitVecVal)((uint32_t)bytes[4 * k] | (uint32_t)bytes[4 * k + 1] << 8 |
                            (uint32_t)bytes[4 * k + 2] << 16 | (uint32_t)bytes[4 * k + 3] << 24);
}

/* Word w of read n, as stored in the soft staging region at 144n + w */
void mnf_ms_model_word(int slot, int word, svBitVecVal *data) {
  to_dpi(slots[slot].reads[word / LDPC_COLS] + WORD_BYTES * (word % LDPC_COLS), data);
}

void mnf_ms_model_decided(int slot, int word, svBitVecVal *data) {
  to_dpi(slots[slot].decided + WORD_BYTES * word, data);
}

int mnf_ms_model_corrected(int slot) { return memcmp(slots[slot].sent, slots[slot].decided, CW_BYTES) == 0; }

/* Decoder state */
static int posterior[LDPC_COLS][LANES];
static int channel_sign[LDPC_COLS][LANES];
static unsigned char q_sign[LAYERS][LAYER_ENTRIES][LANES];
static int state_n1[LAYERS][LANES];
static int state_n2[LAYERS][LANES];
static int state_index[LAYERS][LANES];
static int state_prod[LAYERS][LANES];

void mnf_ms_model_decode(int slot, int max_iter, int norm, int crc_en, int *pass, int *synz,
                         int *iter, int *flips, int *crcok) {
  slot_t *s = &slots[slot];
  int layer_ok[LAYERS];
  int t = 0, stop = 0, count = 0, ok_mask = 0;
  static int q[LAYER_ENTRIES][LANES];
  static int old_sign[LAYER_ENTRIES][LANES];

  /* Channel LLRs */
  for (int j = 0; j < LDPC_COLS; j++) {
    for (int k = 0; k < LANES; k++) {
      int index = get_bit(s->reads[0], j, k) | get_bit(s->reads[1], j, k) << 1 |
                  get_bit(s->reads[2], j, k) << 2;
      int entry = (s->table >> (3 * index)) & 7;
      int magnitude = 8 * (entry & 3) + 4;
      posterior[j][k] = (entry & 4) ? -magnitude : magnitude;
      channel_sign[j][k] = (entry >> 2) & 1;
    }
  }
  for (int r = 0; r < LAYERS; r++) layer_ok[r] = 0;

  /* Iterations */
  while (!stop && t < max_iter) {
    t++;
    for (int r = 0; r < LAYERS; r++) {
      int min1[LANES], min2[LANES], index[LANES], prod[LANES], syndrome = 0;

      /* Read phase */
      for (int k = 0; k < LANES; k++) {
        min1[k] = MAG_MAX;
        min2[k] = MAG_MAX;
        index[k] = 0;
        prod[k] = 0;
      }
      for (int pos = 0; pos < LAYER_ENTRIES; pos++) {
        const entry_t *e = &layer_entries[r][pos];
        for (int k = 0; k < LANES; k++) {
          int p = posterior[e->column][(k + e->shift) % LANES];
          int r_old = 0, magnitude;
          if (t > 1) {
            int m = (pos == state_index[r][k]) ? state_n2[r][k] : state_n1[r][k];
            r_old = (q_sign[r][pos][k] ^ state_prod[r][k]) ? -m : m;
          }
          q[pos][k] = saturate(p - r_old, P_MAX);
          old_sign[pos][k] = p < 0;
          magnitude = abs(q[pos][k]) > MAG_MAX ? MAG_MAX : abs(q[pos][k]);
          if (magnitude < min1[k]) {
            min2[k] = min1[k];
            min1[k] = magnitude;
            index[k] = pos;
          } else if (magnitude < min2[k]) {
            min2[k] = magnitude;
          }
          prod[k] ^= q[pos][k] < 0;
          q_sign[r][pos][k] = q[pos][k] < 0;
        }
      }
      for (int k = 0; k < LANES; k++) {
        int parity = 0;
        for (int pos = 0; pos < LAYER_ENTRIES; pos++) parity ^= old_sign[pos][k];
        syndrome |= parity;
      }
      layer_ok[r] = !syndrome;

      /* Normalized state */
      for (int k = 0; k < LANES; k++) {
        state_n1[r][k] = (min1[k] * norm) >> 4;
        state_n2[r][k] = (min2[k] * norm) >> 4;
        state_index[r][k] = index[k];
        state_prod[r][k] = prod[k];
      }

      /* Write phase */
      for (int pos = 0; pos < LAYER_ENTRIES; pos++) {
        const entry_t *e = &layer_entries[r][pos];
        int changed = 0;
        for (int k = 0; k < LANES; k++) {
          int m = (pos == state_index[r][k]) ? state_n2[r][k] : state_n1[r][k];
          int r_new = (q_sign[r][pos][k] ^ state_prod[r][k]) ? -m : m;
          int p = saturate(q[pos][k] + r_new, P_MAX);
          changed |= (p < 0) != old_sign[pos][k];
          posterior[e->column][(k + e->shift) % LANES] = p;
        }
        if (changed)
          for (int w = 0; w < column_weight[e->column]; w++) layer_ok[column_rows[e->column][w]] = 0;
      }
    }
    ok_mask = 1;
    for (int r = 0; r < LAYERS; r++) ok_mask &= layer_ok[r];
    if (ok_mask) stop = 1;
  }

  /* Decisions, corrected bits, syndrome and CRCs */
  memset(s->decided, 0, CW_BYTES);
  for (int j = 0; j < LDPC_COLS; j++) {
    for (int k = 0; k < LANES; k++) {
      int bit = posterior[j][k] < 0;
      put_bit(s->decided, j, k, bit);
      count += bit != channel_sign[j][k];
    }
  }
  *iter = t;
  *flips = count > FLIPS_MAX ? FLIPS_MAX : count;
  *synz = mnf_dv_syndrome_weight(s->decided) == 0;
  *crcok = 0xff;
  if (crc_en) {
    *crcok = 0;
    for (int sector = 0; sector < SECTORS; sector++) {
      unsigned int stored = 0;
      for (int b = 0; b < 4; b++) stored |= (unsigned int)s->decided[META_BYTE + 16 * sector + 12 + b] << (8 * b);
      if ((unsigned int)mnf_dv_sector_crc(s->decided, sector) == stored) *crcok |= 1 << sector;
    }
  }
  *pass = *synz && *crcok == 0xff;
}

/* Codeword sets of use case 4, written by scripts/uc4.py: a header, a pool of
   sent codewords, then per codeword its pool index and the weak bits with the
   mask of the reads that flip them. Little-endian throughout. */
#define CASE_HEADER 52

static unsigned char *case_blob;
static long case_size;
static int case_count;
static int case_pool;
static int case_table;
static double case_rber;
static long *case_offset;

static unsigned int get_u32(const unsigned char *p) {
  return (unsigned int)p[0] | (unsigned int)p[1] << 8 | (unsigned int)p[2] << 16 | (unsigned int)p[3] << 24;
}

static unsigned int get_u16(const unsigned char *p) { return (unsigned int)p[0] | (unsigned int)p[1] << 8; }

int mnf_ms_model_open(const char *path) {
  gzFile file = gzopen(path, "rb");
  long capacity = 1 << 24;
  long offset;
  uint64_t bits = 0;
  int got;

  if (!file) return -1;
  free(case_blob);
  free(case_offset);
  case_offset = NULL;
  case_blob = (unsigned char *)malloc((size_t)capacity);
  case_size = 0;
  while ((got = gzread(file, case_blob + case_size, (unsigned int)(capacity - case_size))) > 0) {
    case_size += got;
    if (case_size == capacity) {
      capacity *= 2;
      case_blob = (unsigned char *)realloc(case_blob, (size_t)capacity);
    }
  }
  gzclose(file);
  if (got < 0 || case_size < CASE_HEADER || memcmp(case_blob, "MNFUC4", 6) != 0) return -2;

  case_count = (int)get_u32(case_blob + 8);
  case_pool = (int)get_u32(case_blob + 12);
  case_table = (int)get_u32(case_blob + 16);
  for (int b = 0; b < 8; b++) bits |= (uint64_t)case_blob[20 + b] << (8 * b);
  memcpy(&case_rber, &bits, sizeof case_rber);

  case_offset = (long *)malloc(sizeof(long) * (size_t)(case_count > 0 ? case_count : 1));
  offset = CASE_HEADER + (long)CW_BYTES * case_pool;
  for (int n = 0; n < case_count; n++) {
    if (offset + 4 > case_size) return -3;
    case_offset[n] = offset;
    offset += 4 + 3L * get_u16(case_blob + offset + 2);
  }
  return offset == case_size ? case_count : -3;
}

double mnf_ms_model_case_rber(void) { return case_rber; }

/* Codeword n of the open set into a slot; returns the errors of read 0 */
int mnf_ms_model_take(int slot, int number) {
  slot_t *s = &slots[slot];
  const unsigned char *entry;
  int pool, weak, errors = 0;

  if (!case_offset || number < 0 || number >= case_count) return -1;
  entry = case_blob + case_offset[number];
  pool = (int)get_u16(entry);
  weak = (int)get_u16(entry + 2);
  if (pool >= case_pool) return -1;
  memcpy(s->sent, case_blob + CASE_HEADER + (long)CW_BYTES * pool, CW_BYTES);
  for (int n = 0; n < 3; n++) memcpy(s->reads[n], s->sent, CW_BYTES);
  for (int i = 0; i < weak; i++) {
    int position = (int)get_u16(entry + 4 + 2 * i);
    int mask = entry[4 + 2 * weak + i];
    int word = position / LANES, lane = position % LANES;
    for (int n = 0; n < 3; n++)
      if ((mask >> n) & 1) put_bit(s->reads[n], word, lane, !get_bit(s->sent, word, lane));
    errors += mask & 1;
  }
  s->table = case_table;
  return errors;
}

void mnf_ms_model_sent(int slot, int word, svBitVecVal *data) {
  to_dpi(slots[slot].sent + WORD_BYTES * word, data);
}
