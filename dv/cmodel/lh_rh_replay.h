#ifndef LH_RH_REPLAY_H
#define LH_RH_REPLAY_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  int64_t cycle;
  unsigned sub;
  unsigned slot;
  unsigned op;
  unsigned rank;
  unsigned bg;
  unsigned bank;
  unsigned row;
} lh_rh_replay_act_t;

void lh_rh_replay_clear(void);
void lh_rh_replay_note(int64_t cycle, unsigned sub, unsigned slot, uint64_t word);
int lh_rh_replay_save(const char *path, int64_t span);
int lh_rh_replay_load(const char *path, int64_t *span);

/* the recording repeated over two windows at the reset T and L; returns the error count */
int lh_rh_replay_run(const char *name, int move_on, int64_t span);

/* dpi-c */
void tb_benign_acts_reset(void);
void tb_benign_acts_note(long long cycle, int sub, int slot, long long word);
int tb_benign_acts_replay(const char *name, int move_on, long long span, const char *path);

#ifdef __cplusplus
}
#endif

#endif
