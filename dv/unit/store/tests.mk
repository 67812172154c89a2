# window and current-block stores

STORE_WIN_TESTS := store_win8 store_win16 store_win32 store_win64 store_win8_rows \
	store_win8_top
STORE_CUR_TESTS := store_cur8 store_cur16 store_cur32 store_cur64

store_win8_ARGS := -G N=8
store_win16_ARGS := -G N=16
store_win32_ARGS := -G N=32
store_win64_ARGS := -G N=64
store_win8_rows_ARGS := -G N=8 -G RowFirst=32 -G RowCount=168
store_win8_rows_SEED := 2
store_win8_top_ARGS := -G N=8 -G RowCount=168
store_win8_top_SEED := 3
store_cur8_ARGS := -G N=8
store_cur16_ARGS := -G N=16
store_cur32_ARGS := -G N=32
store_cur64_ARGS := -G N=64

$(foreach test,$(STORE_WIN_TESTS),$(eval $(test)_TOP := alt_me_win_store_tb) \
	$(eval $(test)_SOURCES := -f dv/unit/store/alt_me_win_store_tb.f))
$(foreach test,$(STORE_CUR_TESTS),$(eval $(test)_TOP := alt_me_cur_store_tb) \
	$(eval $(test)_SOURCES := -f dv/unit/store/alt_me_cur_store_tb.f))
$(foreach test,$(STORE_WIN_TESTS) $(STORE_CUR_TESTS),$(eval $(call sim_sv_test,$(test))))
