#include <stdio.h>
#include <stdlib.h>

#include "lh_rh_replay.h"

/* replay of a recorded acts.txt, rows moved per repetition or not */
int main(int argc, char **argv)
{
  int64_t span;

  if (argc != 3) {
    printf("usage: %s acts.txt move_on\n", argv[0]);
    return 2;
  }
  if (lh_rh_replay_load(argv[1], &span))
    return 1;
  return lh_rh_replay_run(argv[1], atoi(argv[2]), span) != 0;
}
