ROOT := $(abspath ../../..)
NAME := dmrs

include ../lemma.mk
