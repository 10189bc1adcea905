# Cell-search model self-tests and the search target

TESTS += model_search
$(eval $(call pxo_py_test,model_search,dv/model/tests/test_search.py,))

# Detection rate of 200 searches on AWGN and on the fading channel, outside make test
$(eval $(call pxo_py_test,model_search_rate,dv/model/tests/search_rate.py,--searches 200))
.PHONY: model-search
model-search: test-model_search_rate
