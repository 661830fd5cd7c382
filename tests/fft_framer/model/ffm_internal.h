/* fft_framer reference model: definitions shared by the model's files only. */
#ifndef FFM_INTERNAL_H
#define FFM_INTERNAL_H

#include "ffm.h"

/* The block model's own transform slot, beyond the slots of the interface. */
#define FFM_SLOT_BLK FFM_SLOTS

#endif
