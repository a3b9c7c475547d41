#ifndef BJSTAT_CHECK_H
#define BJSTAT_CHECK_H

#ifdef __cplusplus
extern "C" {
#endif

int bjs_model_check(void);
double bjs_reach_chance(double win, int threshold, int dumps);

#ifdef __cplusplus
}
#endif

#endif
