# Standalone C tests of the reference model and the stream decoder
ND_MODEL_LIBRARY := dv/model/nd_common.c dv/model/nd_decoder.c dv/model/nd_model.c dv/model/nd_scoreboard.c \
  dv/model/nd_balance.c

TESTS += model_decoder
model_decoder_KIND := c
model_decoder_C := dv/model/test/nd_decoder_test.c $(ND_MODEL_LIBRARY)
model_decoder_SEEDS := 1

TESTS += model_reference
model_reference_KIND := c
model_reference_C := dv/model/test/nd_model_test.c $(ND_MODEL_LIBRARY)
model_reference_SEEDS := 1

TESTS += model_fine
model_fine_KIND := c
model_fine_C := dv/model/test/nd_fine_test.c $(ND_MODEL_LIBRARY)
model_fine_SEEDS := 1

TESTS += model_merge
model_merge_KIND := c
model_merge_C := dv/model/test/nd_merge_test.c $(ND_MODEL_LIBRARY)
model_merge_SEEDS := 1
