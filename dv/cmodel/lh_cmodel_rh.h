#ifndef LH_CMODEL_RH_H
#define LH_CMODEL_RH_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LH_RH_ENTRIES 24
#define LH_RH_SUBBANKS 256
#define LH_RH_BANKS 64
#define LH_RH_QUEUE 4
#define LH_RH_PROB_DEFAULT 0x0800u
#define LH_RH_AGE_MAX 2
#define LH_RH_LATENCY 3

enum { LH_RH_LIGHT, LH_RH_HEAVY, LH_RH_OVERLAP };
enum { LH_RH_WORD, LH_RH_FRESH_LIGHT, LH_RH_FRESH_HEAVY };

/* event bits, one per ev_* output */
#define LH_RH_EV_TO_HEAVY 1u
#define LH_RH_EV_HEAVY_WINDOW 2u
#define LH_RH_EV_TO_LIGHT 4u
#define LH_RH_EV_PARITY 8u

typedef struct {
  unsigned row_bits;
  unsigned t;
  unsigned l;
  unsigned prob;
  unsigned radius;
} lh_rh_cfg_t;

typedef struct {
  unsigned rank;
  unsigned bg;
  unsigned bank;
  unsigned row;
  int mit;
  unsigned port;
} lh_rh_act_t;

typedef struct {
  int valid;
  unsigned bank;
  unsigned row;
  int widen;
  int sample;
  unsigned port;
  unsigned events;
} lh_rh_result_t;

typedef struct {
  uint16_t tag[LH_RH_ENTRIES];
  uint16_t count[LH_RH_ENTRIES];
  unsigned spill;
  int mode;
  int state;
  int age;
  int bad_parity;
  int64_t written;
} lh_rh_subbank_t;

/* tracker of one subchannel */
typedef struct {
  int reduced;
  uint32_t lfsr;
  int inject_pending;
  lh_rh_subbank_t subbank[LH_RH_SUBBANKS];
} lh_rh_t;

uint32_t lh_rh_lfsr_step(uint32_t state);
uint32_t lh_rh_lfsr_advance(uint32_t state);
uint32_t lh_rh_seed_for(uint32_t seed, int subch);
unsigned lh_rh_ranks(int reduced);
unsigned lh_rh_bgs(int reduced);
unsigned lh_rh_bank_index(int reduced, unsigned rank, unsigned bg, unsigned bank);
unsigned lh_rh_subbank_index(int reduced, unsigned rank, unsigned bg, unsigned bank,
                             unsigned subbank);
unsigned lh_rh_row_subbank(unsigned row, unsigned row_bits);
unsigned lh_rh_row_tag(unsigned row, unsigned row_bits);
int lh_rh_cfg_valid(const lh_rh_cfg_t *cfg, uint32_t seed, unsigned refs,
                    unsigned meter_ivl);

void lh_rh_init(lh_rh_t *rh, int reduced, uint32_t seed);
void lh_rh_load_lfsr(lh_rh_t *rh, uint32_t seed);
void lh_rh_clear_all(lh_rh_t *rh);
void lh_rh_window_tick(lh_rh_t *rh, unsigned rank);
void lh_rh_inject_parity(lh_rh_t *rh);

/* one ACT in issue order; cycle is that of its update, which decides
   whether the stored word is read from the ram or forwarded */
void lh_rh_update(lh_rh_t *rh, const lh_rh_cfg_t *cfg, int fail_closed,
                  const lh_rh_act_t *act, int64_t cycle, lh_rh_result_t *result);

/* cycle view of lh_rh: stage c in cycle n+2, outputs in n+3 */
typedef struct {
  int act_valid;
  uint32_t act_addr;
  int act_mit;
  unsigned act_port;
  unsigned window_tick;
  int clear_all;
  int fail_closed;
  int lfsr_load;
  uint32_t seed;
  int inject_parity;
  lh_rh_cfg_t cfg;
} lh_rh_inputs_t;

typedef struct {
  lh_rh_result_t out;
  int idle;
} lh_rh_outputs_t;

typedef struct {
  lh_rh_t rh;
  int64_t cycle;
  int stage_valid[3];
  uint32_t stage_addr[3];
  int stage_mit[3];
  unsigned stage_port[3];
  lh_rh_result_t out;
} lh_rh_pipe_t;

void lh_rh_pipe_reset(lh_rh_pipe_t *pipe, int reduced, uint32_t seed);
void lh_rh_pipe_cycle(lh_rh_pipe_t *pipe, const lh_rh_inputs_t *in,
                      lh_rh_outputs_t *now);

/* mitigation queues of one subchannel */
typedef struct {
  unsigned next;
  unsigned high;
  unsigned aggressor;
  int skip;
  int sample;
  unsigned port;
} lh_mit_entry_t;

typedef struct {
  int count;
  lh_mit_entry_t entry[LH_RH_QUEUE];
  int64_t last_act;
} lh_mit_queue_t;

typedef struct {
  int errors;
  lh_mit_queue_t queue[LH_RH_BANKS];
} lh_mit_t;

void lh_mit_init(lh_mit_t *mit);
void lh_mit_victims(unsigned row, unsigned radius, unsigned row_bits,
                    unsigned *low, unsigned *high);
void lh_mit_trigger(lh_mit_t *mit, const lh_rh_cfg_t *cfg,
                    const lh_rh_result_t *trig);
int lh_mit_expected(const lh_mit_t *mit, unsigned bank, unsigned *row,
                    unsigned *port);
int lh_mit_issue(lh_mit_t *mit, unsigned bank, unsigned row, int64_t cycle);
void lh_mit_retire(lh_mit_t *mit, int64_t cycle);
int lh_mit_busy(const lh_mit_t *mit, unsigned bank);

/* dpi-c, one lh_rh instance */
void lh_rh_dpi_reset(int reduced, int seed);
void lh_rh_dpi_cycle(int rst_n, int act_valid, int act_addr, int act_mit, int act_port,
                     int window_tick, int clear_all, int fail_closed, int lfsr_load,
                     int seed, int inject_parity, int row_bits, int t, int l, int prob,
                     int *trig_valid, int *trig_bank, int *trig_row, int *trig_widen,
                     int *trig_sample, int *trig_port, int *events, int *idle);
int lh_rh_dpi_mode(int subbank);
int lh_rh_dpi_spill(int subbank);
int lh_rh_dpi_lfsr(void);
int lh_rh_dpi_valid(int t, int l, int radius, int prob, int seed, int refs,
                    int meter_ivl);

#ifdef __cplusplus
}
#endif

#endif
