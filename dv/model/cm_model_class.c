// ============================================================================
// cm_model_class.c : model classes, margin and winning class
// ============================================================================

#include <string.h>

#include "cm_model.h"
#include "cm_model_int.h"

// ============================================================================
// Bank class registers
// ============================================================================
#define CLASSES_RESET 0x00002101u
#define CLASSES_MASK  0x0000FF07u

typedef struct {
  uint32_t classes;
  uint32_t base[CMM_MODEL_CLASSES];
} class_bank_t;

static class_bank_t class_bank[2];

void cmm_class_reset(void) {
  memset(class_bank, 0, sizeof(class_bank));
  class_bank[0].classes = CLASSES_RESET;
  class_bank[1].classes = CLASSES_RESET;
}

static int base_index(int offset) {
  switch (offset) {
    case CMM_REG_BASE_SCORE:   return 0;
    case CMM_REG_BASE_SCORE_1: return 1;
    case CMM_REG_BASE_SCORE_2: return 2;
    case CMM_REG_BASE_SCORE_3: return 3;
    default:                   return -1;
  }
}

int cmm_class_register(int offset) {
  return offset == CMM_REG_CLASSES || base_index(offset) >= 0;
}

uint32_t cmm_class_read(int bank, int offset) {
  const class_bank_t *page = &class_bank[bank & 1];

  if (offset == CMM_REG_CLASSES) {
    return page->classes;
  }
  return base_index(offset) >= 0 ? page->base[base_index(offset)] : 0;
}

int cmm_class_write(int bank, int offset, uint32_t value) {
  class_bank_t *page = &class_bank[bank & 1];
  int           count;
  int           k;

  if (offset != CMM_REG_CLASSES) {
    page->base[base_index(offset)] = value & 0xFFFF;
    return 0;
  }

  value &= CLASSES_MASK;
  count = (int)(value & 7);
  if (count < 1 || count > CMM_MODEL_CLASSES) {
    return 1;
  }
  for (k = 0; k < CMM_MODEL_CLASSES; k++) {
    if (((value >> (8 + 2 * k)) & 3) == CMM_SATURATED) {
      return 1;
    }
  }
  page->classes = value;
  return 0;
}

int cmm_class_count(int bank) {
  return (int)(class_bank[bank & 1].classes & 7);
}

// ============================================================================
// Decision
// ============================================================================
void cmm_decide(const int *features, int ch, int bank, cmm_decision_t *decision) {
  const class_bank_t *page  = &class_bank[bank & 1];
  int                 count = cmm_class_count(bank);
  int                 trees = cmm_bank_trees(bank);
  int32_t             score[CMM_MODEL_CLASSES];
  int32_t             best  = 0;
  int                 tree;
  int                 k;

  // Round-major leaf sums
  for (k = 0; k < CMM_MODEL_CLASSES; k++) {
    score[k] = (int16_t)(page->base[k] & 0xFFFF);
  }
  for (tree = 0; tree < trees; tree++) {
    score[tree % count] += cmm_tree_leaf(features, bank, tree);
  }

  // Margin over the best other class
  if (count > 1) {
    best = score[1];
    for (k = 2; k < count; k++) {
      if (score[k] > best) {
        best = score[k];
      }
    }
  }
  decision->margin = score[0] - best;

  // Winner, lowest class on a tie
  if (decision->margin >= cmm_bank_threshold(bank, ch)) {
    decision->model_class = 0;
  } else {
    decision->model_class = 1;
    for (k = 2; k < count; k++) {
      if (score[k] > score[decision->model_class]) {
        decision->model_class = k;
      }
    }
  }

  // Rule order: saturated, pile-up, class map
  if (features[7] & 1) {
    decision->class_id = CMM_SATURATED;
  } else if (features[7] & 2) {
    decision->class_id = CMM_PILEUP;
  } else {
    decision->class_id = (int)((page->classes >> (8 + 2 * decision->model_class)) & 3);
  }
}

// ============================================================================
// Tree evaluation entry points
// ============================================================================
int cm_model_eval_multi(const int *features, int ch, int bank, int *margin, int *model_class) {
  cmm_decision_t decision;

  if (ch < 0 || ch >= CMM_CHANNELS) {
    ch = 0;
  }
  cmm_decide(features, ch, bank & 1, &decision);
  *margin      = decision.margin;
  *model_class = decision.model_class;
  return decision.class_id;
}

int cm_model_eval_bank(const int *features, int ch, int bank, int *score) {
  int model_class;

  return cm_model_eval_multi(features, ch, bank, score, &model_class);
}

int cm_model_eval(const int *features, int ch, int *score) {
  return cm_model_eval_bank(features, ch, cm_model_active_bank(), score);
}
