# SOR alone, one bench with a case per test
define SOR_TEST
TESTS += sor/$(1)
$(1)_BENCH := mz_sor
$(1)_ARGS := +test=$(2) $(3)
endef

$(eval $(call SOR_TEST,sor_directed,directed))
$(eval $(call SOR_TEST,sor_reset_mid,reset_mid))
$(eval $(call SOR_TEST,sor_random,random))
$(eval $(call SOR_TEST,sor_rate,rate,+stall=0 +wrreq=100 +wr=100))

# Two first chunks offered in the same cycle after engine 0 was served alone. SOR takes both
# engines at once and walks the OR of their parameters (see the known issues).
$(eval $(call SOR_TEST,sor_same_arrival,same_arrival))


# Further seeds and heavier backpressure, in make regress only
$(eval $(call SOR_TEST,sor_random_s2,random,+stall=60 +wr=40))
sor_random_s2_SEED := 2
$(eval $(call SOR_TEST,sor_random_s3,random,+stall=5 +wrreq=20))
sor_random_s3_SEED := 3
REGRESS_TESTS += sor_random_s2 sor_random_s3
