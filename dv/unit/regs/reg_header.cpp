/* ============================================================================
 * reg_header.cpp  Register header values for the package comparison
 * ============================================================================ */

#include <string.h>
#include "../../../sw/include/epm_regs.h"

struct header_entry {
  const char *name;
  unsigned    value;
};

static const struct header_entry header_table[] = {
  {"ID", EPM_ID},                 {"ID_VALUE", EPM_ID_VALUE},
  {"CTRL", EPM_CTRL},             {"STATUS", EPM_STATUS},
  {"COMMIT", EPM_COMMIT},         {"HOSTS", EPM_HOSTS},
  {"TIM0", EPM_TIM0},             {"TIM1", EPM_TIM1},
  {"TIM2", EPM_TIM2},             {"TIM3", EPM_TIM3},
  {"TIM4", EPM_TIM4},             {"TIM5", EPM_TIM5},
  {"PHYLAT", EPM_PHYLAT},         {"REFCTL", EPM_REFCTL},
  {"SCHED0", EPM_SCHED0},         {"SCHED1", EPM_SCHED1},
  {"PAGE", EPM_PAGE},             {"TEMP", EPM_TEMP},
  {"QOS_RSV", EPM_QOS_RSV},       {"CLEAR_RATE", EPM_CLEAR_RATE},
  {"SCRUB_RATE", EPM_SCRUB_RATE}, {"EXT_CMD", EPM_EXT_CMD},
  {"EXT_STATUS", EPM_EXT_STATUS}, {"EXT_SEL", EPM_EXT_SEL},
  {"EXT_INFO", EPM_EXT_INFO},
  {"SCRUB_CTRL", EPM_SCRUB_CTRL}, {"ERR_CE", EPM_ERR_CE},
  {"ERR_UE", EPM_ERR_UE},         {"ERR_ACCESS", EPM_ERR_ACCESS},
  {"ERR_MALFORM", EPM_ERR_MALFORM}, {"ERR_CLEAR", EPM_ERR_CLEAR},
  {"ERR_SCRUB", EPM_ERR_SCRUB},
  {"FIRST_INFO", EPM_FIRST_INFO}, {"FIRST_RC", EPM_FIRST_RC},
  {"FIRST_HA_LO", EPM_FIRST_HA_LO}, {"FIRST_HA_HI", EPM_FIRST_HA_HI},
  {"INT_STATUS", EPM_INT_STATUS}, {"INT_MASK", EPM_INT_MASK},
  {"HIST_CTRL", EPM_HIST_CTRL},   {"HIST_CLEAR", EPM_HIST_CLEAR},
  {"FWQ_DATA_1", EPM_FWQ_DATA(1)}, {"FWQ_PUSH_1", EPM_FWQ_PUSH(1)},
  {"FWQ_STATUS_3", EPM_FWQ_STATUS(3)}, {"FWQ_DEPTH", EPM_FWQ_DEPTH},
  {"RANGE_BASE_5_6", EPM_RANGE_BASE(5, 6)}, {"RANGE_MAP_5_6", EPM_RANGE_MAP(5, 6)},
  {"QOS_CTRL_7", EPM_QOS_CTRL(7)}, {"QOS_TOKEN_7", EPM_QOS_TOKEN(7)},
  {"QOS_LIMIT_7", EPM_QOS_LIMIT(7)}, {"QOS_CREDIT_7", EPM_QOS_CREDIT(7)},
  {"HIST_1_2_3", EPM_HIST(1, 2, 3)},
  {"INT_CE", EPM_INT_CE},         {"INT_UE", EPM_INT_UE},
  {"INT_ACCESS", EPM_INT_ACCESS}, {"INT_MALFORM", EPM_INT_MALFORM},
  {"INT_PROTOCOL", EPM_INT_PROTOCOL}, {"INT_EXTENT", EPM_INT_EXTENT},
  {"INT_FWQ", EPM_INT_FWQ},
  {"EXT_OP_ADD", EPM_EXT_OP_ADD}, {"EXT_OP_RELEASE", EPM_EXT_OP_RELEASE},
  {"EXT_OP_REASSIGN", EPM_EXT_OP_REASSIGN},
  {"EXT_RESULT_INVALID", EPM_EXT_RESULT_INVALID}, {"EXT_RESULT_BUSY", EPM_EXT_RESULT_BUSY},
  {"EXT_RESULT_PENDING", EPM_EXT_RESULT_PENDING},
  {"FWQ_OP_WAIT", EPM_FWQ_OP_WAIT},
};

/* Returns 1 and the value when the name is known, 0 otherwise */
extern "C" int header_value(const char *name, unsigned *value) {
  for (unsigned i = 0; i < sizeof(header_table) / sizeof(header_table[0]); i++) {
    if (strcmp(header_table[i].name, name) == 0) {
      *value = header_table[i].value;
      return 1;
    }
  }
  return 0;
}
