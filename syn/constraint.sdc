# CLOCK
set clk_name clk
set clk_period 1876
create_clock -name $clk_name -period $clk_period [get_ports clk]

# PORT BUDGETS
# The mesh station, the AXI interconnect and the APB bridge launch from and
# capture into flops on the same clock. Each side of a port gets 30% of the
# period (560 ps), which covers a neighbour's clock-to-output at the slow
# corner (about 90 ps) and the route between the blocks, and leaves 1,316 ps
# for the slice's first or last stage.
#
# The earliest input arrives 35 ps after the edge, a neighbour flop's
# clock-to-output at the fast corner with no logic after it. The minimum
# output delay of -10 ps stands for the hold time of a neighbour's capture
# flop at the fast corner (under 7 ps), with no credit taken for the route.
set input_max 560
set input_min 35
set output_max 560
set output_min -10

set data_inputs [all_inputs -no_clocks]

# BEGIN GENERATED BUDGETS
# Written by syn/port_budget.py from the synthesized port timing of every
# unit with 100 ps of route between units. Regenerate, do not edit.
set unit_port_budgets {
  sfl_axi_master {
    {output 1035 axi_mshr_accept_tag {5}}
    {output 1045 axi_mshr_accept_tag {4}}
    {output 1055 axi_mshr_accept_tag {2-3}}
    {output 1065 axi_mshr_accept_tag {0-1}}
    {output 1000 axi_mshr_accept_valid {}}
    {output 810 axi_mshr_read_req_ready {}}
    {output 810 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
    {output 815 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 382-383 391 395-398 401-402 410-411 413-414 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 489-490 497-500 506 518-519}}
    {output 820 axi_mshr_read_rsp {376 408-409 418 423 485 494-495 505}}
    {output 840 axi_mshr_read_rsp {122 520}}
    {output 850 axi_mshr_read_rsp {0}}
    {output 1320 axi_mshr_read_rsp {526}}
    {output 1360 axi_mshr_read_rsp {525}}
    {output 1370 axi_mshr_read_rsp {523}}
    {output 1385 axi_mshr_read_rsp {521}}
    {output 1390 axi_mshr_read_rsp {524}}
    {output 1395 axi_mshr_read_rsp {522}}
    {output 1390 axi_mshr_read_rsp_valid {}}
    {output 900 axi_read_err_event {44-83}}
    {output 920 axi_read_err_event {86}}
    {output 930 axi_read_err_event {43 84}}
    {output 940 axi_read_err_event {8-9}}
    {output 945 axi_read_err_event {16-21}}
    {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
    {output 1025 axi_read_err_event {5}}
    {output 820 axi_wbb_write_req_ready {}}
    {output 1025 axi_wbb_write_rsp {0}}
    {output 1210 axi_wbb_write_rsp {1}}
    {output 1225 axi_wbb_write_rsp {3}}
    {output 1230 axi_wbb_write_rsp {2 6}}
    {output 1240 axi_wbb_write_rsp {4}}
    {output 1250 axi_wbb_write_rsp {5}}
    {output 1235 axi_wbb_write_rsp_valid {}}
    {output 910 axi_write_err_event {45-83}}
    {output 930 axi_write_err_event {85}}
    {output 935 axi_write_err_event {8-9}}
    {output 940 axi_write_err_event {43-44 84}}
    {output 945 axi_write_err_event {16-21}}
    {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
    {input 1155 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-40}}
    {input 1160 mshr_axi_read_req {41-42 44-46}}
    {input 1165 mshr_axi_read_req {9 17 20 25 30 43 47}}
    {input 885 mshr_axi_read_req_valid {}}
    {input 1555 mshr_axi_read_rsp_ready {}}
    {input 760 wbb_axi_write_req {584-591 593-625}}
    {input 765 wbb_axi_write_req {592}}
    {input 800 wbb_axi_write_req {0-583}}
    {input 960 wbb_axi_write_req {626-629 631}}
    {input 965 wbb_axi_write_req {630}}
    {input 530 wbb_axi_write_req_valid {}}
  }
  sfl_data_array {
    {output 935 data_err_event {86}}
    {output 955 data_err_event {0 11-12 85 87}}
    {output 960 data_err_event {28-39 43-84}}
    {output 965 data_err_event {1-4 8-10 13-15}}
    {output 1020 data_err_event {5-7 16-27 40-42 88}}
    {output 1050 data_err_event {89}}
    {output 1135 data_ingress_wdb_free_p5 {0-4}}
    {output 1140 data_ingress_wdb_free_p5 {5}}
    {output 1010 data_ingress_wdb_read_p4 {0-4}}
    {output 1565 data_ingress_wdb_read_p4 {5}}
    {output 1110 data_mshr_fill_ready {}}
    {output 1570 data_pipe_stall_req {}}
    {output 285 data_rsp_push_p5 {24}}
    {output 290 data_rsp_push_p5 {10 39 70}}
    {output 305 data_rsp_push_p5 {11}}
    {output 310 data_rsp_push_p5 {25 56}}
    {output 315 data_rsp_push_p5 {37 40 53-55 68 71}}
    {output 320 data_rsp_push_p5 {22}}
    {output 325 data_rsp_push_p5 {38 42 45 62-64}}
    {output 330 data_rsp_push_p5 {9 15-18 23 27 30-33 46-48 58 69}}
    {output 335 data_rsp_push_p5 {12 61}}
    {output 340 data_rsp_push_p5 {19 34 65}}
    {output 345 data_rsp_push_p5 {59-60 84 86}}
    {output 350 data_rsp_push_p5 {8 13 21 29 35-36 43-44 66-67}}
    {output 355 data_rsp_push_p5 {14 20 28 98 168 184 199 284 312}}
    {output 360 data_rsp_push_p5 {73 99 102-103 136 139 143 145 149 153-155 160 164 169 171-173 175 190-191 272-273 285 287 297-298 300 302-303 313 318-319}}
    {output 365 data_rsp_push_p5 {1 41 140 144 147-148 150 156-157 174 188-189 192 268-269 281 286 288 299 301 314 317}}
    {output 370 data_rsp_push_p5 {26 76 85 92 97 100 107 170 178-180 183 267 276 279-280 289 292-295 304 311}}
    {output 375 data_rsp_push_p5 {50-52 77 82 91 105-106 112 121-123 128 137-138 151-152 166-167 177 181-182 271 296 306-307 310 320 327}}
    {output 380 data_rsp_push_p5 {72 163 165 176 305 308-309}}
    {output 385 data_rsp_push_p5 {57 80-81 95-96 110-111 113-114 116-119 126-127 162}}
    {output 390 data_rsp_push_p5 {49 74 83 87-88 101 115 141-142 158-159 185-187 270 282-283 315-316 333-334 342 344 347-348 357 359 363 390}}
    {output 395 data_rsp_push_p5 {146 161 195-197 241 332 336 338 343 346 351-353 361 364 366 368 379 382 456 469 484 500}}
    {output 400 data_rsp_push_p5 {4 193-194 198 243 256 264-266 274-275 278 330 358 388 391 461-462 468 475-477 483 490-492 506 508}}
    {output 405 data_rsp_push_p5 {75 78-79 89-90 93-94 104 108-109 120 124-125 135 209 224 239 242 246-247 255 277 290-291 321-326 367 384 466-467 481-482 496 498 512}}
    {output 410 data_rsp_push_p5 {0 202 216 218 223 231 233 394 397 406 409-411 413 421 425-426 441 443-444 452 499}}
    {output 415 data_rsp_push_p5 {130-131 133 206-208 221 230 236 238 252 393 396 408 423 438 454 457 463 478 493 497 509}}
    {output 420 data_rsp_push_p5 {129 132 134 201 210-211 215 222 225-227 249 254 329 331 340-341 345 349 355-356 360 362 369-370 373 376-378 380 386-387 389 400-402 415-416 429-432 437 446-447 459 488}}
    {output 425 data_rsp_push_p5 {203 212 214 229 232 237 240 253 337 339 354 383 385 398 404-405 420 428 439 450-451 458 470-473 485-487 501-503}}
    {output 430 data_rsp_push_p5 {200 213 228 244-245 365 392 460 474 489 504-505 507}}
    {output 435 data_rsp_push_p5 {2 328 335 371-372 374-375 412 418-419 442 449 464-465 494 510-511}}
    {output 440 data_rsp_push_p5 {3 204-205 217 219 234 248 263 350 381 395 424 427 440 479-480 495}}
    {output 445 data_rsp_push_p5 {7 250 403 407 422 434-436 453 455}}
    {output 450 data_rsp_push_p5 {220 235 251 260 417}}
    {output 455 data_rsp_push_p5 {257 261 399 414 445 448 516-517 519}}
    {output 460 data_rsp_push_p5 {259 433 513 518}}
    {output 465 data_rsp_push_p5 {5 514-515}}
    {output 475 data_rsp_push_p5 {6}}
    {output 480 data_rsp_push_p5 {262}}
    {output 485 data_rsp_push_p5 {258}}
    {output 870 data_rsp_push_p5 {533}}
    {output 950 data_rsp_push_p5 {520-532}}
    {output 1125 data_rsp_push_valid_p5 {}}
    {output 240 data_wbb_data_p5 {74 103}}
    {output 245 data_wbb_data_p5 {88 134}}
    {output 250 data_wbb_data_p5 {89}}
    {output 255 data_wbb_data_p5 {75 86 104 118 120 135}}
    {output 265 data_wbb_data_p5 {73 80 82 94 101-102 106 112 117 119 128 132}}
    {output 270 data_wbb_data_p5 {79 81 87 91 95-97 109 111 122 126-127 129 133}}
    {output 275 data_wbb_data_p5 {76 110 125}}
    {output 280 data_wbb_data_p5 {83-84 98 100 130 148 150}}
    {output 285 data_wbb_data_p5 {72 77 85 93 99 107-108 123-124 131 137 163 236 348 377}}
    {output 290 data_wbb_data_p5 {1 78 92 162 166-167 203 207 209 213 217 224 228 232 237 239 248 254-255 263 349 361-362 364 376}}
    {output 295 data_wbb_data_p5 {105 115 136 141 186-187 200 208 211-212 218-219 233 235 238 241 245-247 253 332-333 336-337 345 350-352 363 365-368 378 381-383}}
    {output 300 data_wbb_data_p5 {90 121 140 144 146 149 155-156 161 164 169-171 176 180 185 191-192 202 204 214-216 220-221 226 229 231 234 242-244 252 256 331 340 343-344 353 356-360 370-371 374-375 384 391}}
    {output 305 data_wbb_data_p5 {113-114 116 174 190 201 227 230 240 259 335 369 372-373 397-398 411 428 454}}
    {output 310 data_wbb_data_p5 {4 145 159-160 175 177-179 181-183 334 346-347 379-380 396 400 412 548}}
    {output 315 data_wbb_data_p5 {138 147 151-152 165 205-206 210 222-223 225 249-251 260-261 305-306 310-311 402 406-408 410 415-417 421 423 425 427 430 432 443 446 520 533 540 564}}
    {output 320 data_wbb_data_p5 {139 142-143 153-154 157-158 168 172-173 184 188-189 199 257-258 262 294-295 307 320 328-330 338-339 341-342 354-355 394 422 431 448 452 455 460 525-526 531-532 539 541 546-547 554-556 562 570 572}}
    {output 325 data_wbb_data_p5 {0 265-266 273 279-280 282 288 290 297 303 319 385-390 461 464-465 473-475 477 489-490 505 507-508 516 530 545 560 563 576}}
    {output 330 data_wbb_data_p5 {193-198 270-272 275 285 287 291 293 300 302 316 457-458 470 472 485 487 501-502 518 521 523 527 542 552 557 561 565 573}}
    {output 335 data_wbb_data_p5 {267 274 276 278 286 289 296 304 313 317-318 393 395 403-405 409 413 418-420 424 426 433-435 437 439-442 444 449-451 453 466 469 479-480 484 493-496 510-511 534-535 537 550 566-567}}
    {output 340 data_wbb_data_p5 {3 264 277 281 292 301 308-309 312 327 392 401 414 429 436 445 447 456 459 462 468 482-483 492 503 506 513-515 519 522 524 536 538 549 551 553 558 568-569 571}}
    {output 345 data_wbb_data_p5 {2 283 399 438 476 504 528-529 543-544 559 574-575}}
    {output 350 data_wbb_data_p5 {7 268-269 298 314 463 467 471 478 486 488 491 497-500 517}}
    {output 355 data_wbb_data_p5 {5 284 299 315 321 324-325 481 512 580-581 583}}
    {output 360 data_wbb_data_p5 {6 323 509 577-579 582}}
    {output 370 data_wbb_data_p5 {326}}
    {output 375 data_wbb_data_p5 {322}}
    {output 615 data_wbb_data_p5 {8-71}}
    {output 950 data_wbb_data_p5 {584-588}}
    {output 1045 data_wbb_data_p5 {589}}
    {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
    {input 710 ingress_wdb_rdata {10-11 65-67}}
    {input 715 ingress_wdb_rdata {33-34}}
    {input 720 ingress_wdb_rdata {25 28-29 35}}
    {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
    {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
    {input 745 ingress_wdb_rdata {2}}
    {input 750 ingress_wdb_rdata {4}}
    {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
    {input 760 ingress_wdb_rdata {3}}
    {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
    {input 370 mshr_data_fill {522}}
    {input 375 mshr_data_fill {520-521 523}}
    {input 430 mshr_data_fill {532}}
    {input 665 mshr_data_fill {40 64 139 152 160 447-448}}
    {input 670 mshr_data_fill {31 82 88 93 95-97 99 103-104 108 111 114 126 142 153 158 161 165 176 182 202 216-217 222-225 231 256 261 279 285 289 314 316-320 368 376 409 415-418 420 422-423 426 428 431 445-446}}
    {input 675 mshr_data_fill {8 18 21 25 28-29 33 35-36 38-39 43-44 46-47 51-52 56-60 62 66 70 75 83 85-87 90-91 98 100 102 106 110 112 116-117 119-120 122 127-128 131 135 146 148-151 156-157 159 166-168 179-181 184 192-193 200 206 209 213-214 218-219 221 226 228-229 234 236 238-239 242 244-248 252 257 259 262-263 265 267 271 274 276-278 290 293-294 296 298 300-304 307-310 312 321 325-328 333-334 340 345 353 355 360 363 365-367 375 380 382 384 387 389-391 394 402 405 407-408 412 424 434 437-439 453-455 459 462 464 466 469 471 473 476-479 483 490-492 495-496 499 502-504 508 510 515 517-519}}
    {input 680 mshr_data_fill {10 20 24 30 37 42 48 50 74 92 129 133 140 145 162 175 186-187 190-191 194 198 208 215 227 230 241 243 258 264 272-273 286-287 291 295 299 406 430 472 481 486 494 509 513}}
    {input 690 mshr_data_fill {11 138 507}}
    {input 695 mshr_data_fill {23 27 45 53 63 69 71 78 80 89 124 136-137 164 171-172 174 183 188 210 250 281 306 315 331 336-338 343 351-352 358-359 383 395 401 414 419 421 440-442 444 461}}
    {input 700 mshr_data_fill {12-14 16-17 19 22 34 54 67 76 81 84 94 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 205 207 211-212 220 233 251 255 260 270 275 280 283-284 292 297 305 311 313 324 341 344 347-349 357 369 371 379 381 385 388 393 397-399 403-404 411 427 432 436 451-452 457 465 468 470 480 482 488-489 501 506 511-512 516}}
    {input 705 mshr_data_fill {26 65 101 170 266 288 361 364 373 449-450 458 467 475 484 487 514}}
    {input 715 mshr_data_fill {32 72 173 189 329-330 350 429 505}}
    {input 720 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 185 196 232 237 240 268 282 339 342 400 413 425 433 443 456 498 500}}
    {input 725 mshr_data_fill {49 55 73 79 163 204 253-254 322-323 332 354 356 372 374 377-378 386 396}}
    {input 730 mshr_data_fill {1-2 5-6 370 410 435 460 463}}
    {input 735 mshr_data_fill {3-4}}
    {input 740 mshr_data_fill {9 15 485 493}}
    {input 745 mshr_data_fill {169 235 249 335 346 392 497}}
    {input 750 mshr_data_fill {269 474}}
    {input 755 mshr_data_fill {7}}
    {input 770 mshr_data_fill {362}}
    {input 775 mshr_data_fill {0}}
    {input 875 mshr_data_fill {524-529 531}}
    {input 895 mshr_data_fill {530}}
    {input 1030 pipe_data_cmd_p3 {26-30}}
    {input 1035 pipe_data_cmd_p3 {1-12}}
    {input 1065 pipe_data_cmd_p3 {86}}
    {input 1085 pipe_data_cmd_p3 {79 84}}
    {input 1090 pipe_data_cmd_p3 {0 85}}
    {input 1095 pipe_data_cmd_p3 {80-83}}
    {input 1165 pipe_data_cmd_p3 {24}}
    {input 1185 pipe_data_cmd_p3 {13}}
    {input 1245 pipe_data_cmd_p3 {15}}
    {input 1345 pipe_data_cmd_p3 {17}}
    {input 1350 pipe_data_cmd_p3 {16 18-20}}
    {input 1520 pipe_data_cmd_p3 {32}}
    {input 1535 pipe_data_cmd_p3 {21}}
    {input 1545 pipe_data_cmd_p3 {14 22-23 87}}
    {input 1555 pipe_data_cmd_p3 {25 31}}
    {input 1565 pipe_data_cmd_p3 {76-77}}
    {input 1585 pipe_data_cmd_p3 {75}}
    {input 1600 pipe_data_cmd_p3 {78}}
    {input 1620 pipe_data_cmd_p3 {41-47}}
    {input 1625 pipe_data_cmd_p3 {48}}
    {input 1635 pipe_data_cmd_p3 {33-39}}
    {input 1640 pipe_data_cmd_p3 {40}}
    {input 1655 pipe_data_cmd_p3 {49-74}}
    {input 995 pipe_stall {}}
  }
  sfl_err_rec {
    {input 930 err_events {269}}
    {input 935 err_events {629}}
    {input 955 err_events {365}}
    {input 960 err_events {0-15 28-31 40-42 101-105 130-132 177 185-187 196-207 220-222 268 270-301 313-357 360-364 366-367 370-375 382-402 445 447-457 460-465 472-492 536-624 626 630-637 641-645 658-672 715 717}}
    {input 965 err_events {359}}
    {input 975 err_events {719}}
    {input 990 err_events {89}}
    {input 1015 err_events {175 181-184}}
    {input 1020 err_events {16-27 32-39 85 87 188-190 193-195 212-219 223-264 310 625 638-640 646-657 673-714}}
    {input 1025 err_events {43-84 180 191-192 208-211 265 267 302-309 311-312}}
    {input 1035 err_events {376-381 466-471}}
    {input 1040 err_events {86 368-369 493-494 534}}
    {input 1045 err_events {266 458-459 627-628}}
    {input 1050 err_events {403 444 535}}
    {input 1055 err_events {358 716}}
    {input 1060 err_events {446}}
    {input 1065 err_events {88 129}}
    {input 1070 err_events {495-524}}
    {input 1075 err_events {525-533 718}}
    {input 1085 err_events {127 404-443}}
    {input 1090 err_events {122 128}}
    {input 1095 err_events {98-100 125}}
    {input 1100 err_events {123-124 126}}
    {input 1105 err_events {96}}
    {input 1115 err_events {90 97 106-112 117-121 178}}
    {input 1120 err_events {176}}
    {input 1125 err_events {133-134}}
    {input 1130 err_events {135-174}}
    {input 1155 err_events {113-116}}
    {input 1165 err_events {91-95}}
    {input 1315 err_events {179}}
    {output 970 err_regs_status {39}}
    {output 975 err_regs_status {24 35 40-41 43 99}}
    {output 980 err_regs_status {37 102 120}}
    {output 985 err_regs_status {13 30 56}}
    {output 990 err_regs_status {5 15 17 21 31 42 118}}
    {output 995 err_regs_status {6 16 22 29 34 88 117 124}}
    {output 1000 err_regs_status {2 20 33 48 65 71 79 90 93 101 107 111 126}}
    {output 1005 err_regs_status {12 14 32 38 62 83 96 130-131}}
    {output 1010 err_regs_status {18-19 28 57 59 85-86 95 97 100 122-123}}
    {output 1015 err_regs_status {8 36 58 98 104 121}}
    {output 1020 err_regs_status {4 44 49 52 60-61 66 84 87 92 94 103 108 127}}
    {output 1025 err_regs_status {0 11 45-46 54 64 68 74-75 89 105}}
    {output 1030 err_regs_status {47 63 67 72 78 82}}
    {output 1035 err_regs_status {1 3 9 25 51 69 81 129}}
    {output 1040 err_regs_status {10 26 55 70 73 76 91 115 119 125}}
    {output 1045 err_regs_status {7 23 112 116 128}}
    {output 1050 err_regs_status {106}}
    {output 1055 err_regs_status {27 50 77 110 113-114}}
    {output 1060 err_regs_status {109}}
    {output 1065 err_regs_status {53 80}}
    {input 775 regs_err_ctrl {17}}
    {input 790 regs_err_ctrl {2 13}}
    {input 810 regs_err_ctrl {5 8}}
    {input 820 regs_err_ctrl {6-7 12}}
    {input 830 regs_err_ctrl {1 4 9-11}}
    {input 875 regs_err_ctrl {3}}
    {input 970 regs_err_ctrl {15}}
    {input 985 regs_err_ctrl {14}}
    {input 990 regs_err_ctrl {0}}
    {input 1120 regs_err_ctrl {19}}
    {input 1130 regs_err_ctrl {30}}
    {input 1150 regs_err_ctrl {22 25 29}}
    {input 1155 regs_err_ctrl {26-28}}
    {input 1160 regs_err_ctrl {18 23-24}}
    {input 1165 regs_err_ctrl {16}}
    {input 1170 regs_err_ctrl {21}}
    {input 1190 regs_err_ctrl {20}}
  }
  sfl_ingress {
    {input 840 data_ingress_wdb_free_p5 {5}}
    {input 845 data_ingress_wdb_free_p5 {0-4}}
    {input 415 data_ingress_wdb_read_p4 {5}}
    {input 975 data_ingress_wdb_read_p4 {0-4}}
    {output 920 ingress_err_event {88}}
    {output 940 ingress_err_event {86}}
    {output 955 ingress_err_event {43-84}}
    {output 960 ingress_err_event {16-27 85}}
    {output 965 ingress_err_event {32-39 87}}
    {output 990 ingress_err_event {89}}
    {output 1020 ingress_err_event {0-15 28-31 40-42}}
    {output 315 ingress_maint_op_taken {}}
    {output 1060 ingress_mshr_wdb_grant {}}
    {output 705 ingress_pipe_op_p0 {64}}
    {output 735 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {output 750 ingress_pipe_op_p0 {69-71 78-81}}
    {output 765 ingress_pipe_op_p0 {110-137}}
    {output 790 ingress_pipe_op_p0 {138}}
    {output 850 ingress_pipe_op_p0 {94-100 102-108}}
    {output 860 ingress_pipe_op_p0 {140 142}}
    {output 870 ingress_pipe_op_p0 {101 109}}
    {output 875 ingress_pipe_op_p0 {143}}
    {output 885 ingress_pipe_op_p0 {54-55}}
    {output 890 ingress_pipe_op_p0 {141}}
    {output 895 ingress_pipe_op_p0 {144}}
    {output 910 ingress_pipe_op_p0 {3}}
    {output 915 ingress_pipe_op_p0 {28-51 53 139}}
    {output 920 ingress_pipe_op_p0 {52}}
    {output 930 ingress_pipe_op_p0 {0-2}}
    {output 950 ingress_pipe_op_p0 {8-10}}
    {output 965 ingress_pipe_op_p0 {4-7}}
    {output 975 ingress_pipe_op_p0 {11}}
    {output 1005 ingress_pipe_op_p0 {12-18}}
    {output 1010 ingress_pipe_op_p0 {20-26}}
    {output 1030 ingress_pipe_op_p0 {19 27}}
    {output 1040 ingress_pipe_op_p0 {57}}
    {output 1045 ingress_pipe_op_p0 {56}}
    {output 1070 ingress_pipe_op_p0 {58}}
    {output 1310 ingress_pipe_op_p0 {146}}
    {output 1325 ingress_pipe_op_p0 {145}}
    {output 1605 ingress_pipe_stall_req {}}
    {output 905 ingress_req_err_event {88}}
    {output 925 ingress_req_err_event {86}}
    {output 960 ingress_req_err_event {8-10 16-27 43-84}}
    {output 1005 ingress_req_err_event {89}}
    {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
    {output 1215 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
    {output 1220 ingress_wdb_rdata {3}}
    {output 1225 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
    {output 1230 ingress_wdb_rdata {4}}
    {output 1235 ingress_wdb_rdata {2}}
    {output 1250 ingress_wdb_rdata {14 19-22 36-38 51-54 57-58 62-63 68-70}}
    {output 1255 ingress_wdb_rdata {12-13 15 17-18 23 27 31 39 44-47 49-50 55-56 60-61 71}}
    {output 1260 ingress_wdb_rdata {25-26 28-30}}
    {output 1265 ingress_wdb_rdata {33-35}}
    {output 1270 ingress_wdb_rdata {10 65-67}}
    {output 1275 ingress_wdb_rdata {8-9 11 16 24 32 40-43 48 59 64}}
    {input 845 maint_ingress_init_done {}}
    {input 605 maint_ingress_op {58}}
    {input 655 maint_ingress_op {19 27}}
    {input 660 maint_ingress_op {18 20-21 26 57}}
    {input 665 maint_ingress_op {24}}
    {input 670 maint_ingress_op {56}}
    {input 675 maint_ingress_op {12-13}}
    {input 680 maint_ingress_op {16 22 25}}
    {input 685 maint_ingress_op {23}}
    {input 690 maint_ingress_op {4 11}}
    {input 695 maint_ingress_op {5 8 10 14}}
    {input 700 maint_ingress_op {17}}
    {input 705 maint_ingress_op {15}}
    {input 710 maint_ingress_op {6}}
    {input 715 maint_ingress_op {9}}
    {input 720 maint_ingress_op {7}}
    {input 1090 maint_ingress_op {0-3}}
    {input 1120 maint_ingress_op {28-29 39}}
    {input 1125 maint_ingress_op {30-38 40-47}}
    {input 1135 maint_ingress_op {48-55}}
    {input 745 maint_ingress_op_valid {}}
    {input 810 mshr_ingress_wdb_free {5}}
    {input 830 mshr_ingress_wdb_free {0 2-3}}
    {input 835 mshr_ingress_wdb_free {1 4}}
    {input 635 mshr_ingress_wdb_read {5}}
    {input 1105 mshr_ingress_wdb_read {0-4}}
    {input 880 pipe_ingress_hold {}}
    {input 1050 pipe_ingress_outcome_p3 {11-15}}
    {input 1130 pipe_ingress_outcome_p3 {0}}
    {input 1170 pipe_ingress_outcome_p3 {1}}
    {input 1190 pipe_ingress_outcome_p3 {2}}
    {input 1275 pipe_ingress_outcome_p3 {3}}
    {input 1300 pipe_ingress_outcome_p3 {5}}
    {input 1340 pipe_ingress_outcome_p3 {4}}
    {input 1350 pipe_ingress_outcome_p3 {16}}
    {input 1400 pipe_ingress_outcome_p3 {7}}
    {input 1425 pipe_ingress_outcome_p3 {8}}
    {input 1450 pipe_ingress_outcome_p3 {6}}
    {input 1465 pipe_ingress_outcome_p3 {10}}
    {input 1535 pipe_ingress_outcome_p3 {9}}
    {input 995 pipe_stall {}}
    {input 525 wake {3-4 19-20 35-36 51-52}}
    {input 530 wake {12 28 44 60}}
    {input 535 wake {6-8 13 15-16 22-24 29 31-32 38-40 45 47-48 54-56 61 63-64}}
    {input 540 wake {5 21 37 53}}
    {input 545 wake {10 14 17-18 25-26 30 33-34 41-42 46 50 58 62 65-66}}
    {input 550 wake {9 11 27 43 49 57 59}}
    {input 640 wake {115}}
    {input 650 wake {75}}
    {input 655 wake {84 99}}
    {input 660 wake {79 100 104 108 116}}
    {input 665 wake {76 80-81 87-88 92 107 119}}
    {input 670 wake {67 83 85-86 95-96 103 112 117-118 120-121 129}}
    {input 675 wake {77-78 93 102 111 114}}
    {input 680 wake {74 89-90 94 97 106}}
    {input 685 wake {101 105 109-110 113 122 127-128}}
    {input 690 wake {91}}
    {input 695 wake {68 71-72}}
    {input 700 wake {70}}
    {input 705 wake {69 73}}
    {input 710 wake {125}}
    {input 715 wake {98}}
    {input 720 wake {82 126 130}}
    {input 725 wake {123}}
    {input 745 wake {124}}
    {input 750 wake {1}}
    {input 755 wake {0}}
    {input 950 wake {2}}
  }
  sfl_maint {
    {input 435 cfg_live {69-70}}
    {input 480 cfg_live {66}}
    {input 505 cfg_live {68}}
    {input 515 cfg_live {65}}
    {input 520 cfg_live {64}}
    {input 540 cfg_live {67}}
    {input 875 cfg_live {33 48-49 51}}
    {input 880 cfg_live {32 38 40-41 43 57-59}}
    {input 885 cfg_live {16 19 35 46 50 56}}
    {input 890 cfg_live {0-1 3 6 8-9 11 18 24-27}}
    {input 895 cfg_live {14 17}}
    {input 905 cfg_live {34 52-53}}
    {input 910 cfg_live {36-37 42 44-45 54-55 60-61 63}}
    {input 915 cfg_live {20-21 29 39 47 62}}
    {input 920 cfg_live {2 4-5 10 12-13 22-23 28 31}}
    {input 925 cfg_live {7 15 30}}
    {input 1665 ingress_maint_op_taken {}}
    {output 1140 maint_ingress_init_done {}}
    {output 850 maint_ingress_op {48-55}}
    {output 860 maint_ingress_op {28-47}}
    {output 890 maint_ingress_op {3}}
    {output 895 maint_ingress_op {0-2}}
    {output 1260 maint_ingress_op {7}}
    {output 1265 maint_ingress_op {9}}
    {output 1270 maint_ingress_op {6}}
    {output 1280 maint_ingress_op {15}}
    {output 1285 maint_ingress_op {5 8 14 17}}
    {output 1290 maint_ingress_op {4 10-11}}
    {output 1295 maint_ingress_op {23}}
    {output 1300 maint_ingress_op {16 22 25}}
    {output 1305 maint_ingress_op {12-13}}
    {output 1310 maint_ingress_op {56}}
    {output 1315 maint_ingress_op {24}}
    {output 1320 maint_ingress_op {18 20-21 26 57}}
    {output 1325 maint_ingress_op {19 27}}
    {output 1375 maint_ingress_op {58}}
    {output 1235 maint_ingress_op_valid {}}
    {output 1015 maint_pred_flush {0-1}}
    {output 1045 maint_pred_flush {2}}
    {output 1230 maint_sampler_rotate {}}
    {output 980 maint_status {40}}
    {output 1000 maint_status {0}}
    {output 1020 maint_status {35}}
    {output 1030 maint_status {1 29 34}}
    {output 1035 maint_status {18 23 36}}
    {output 1040 maint_status {26 37-38}}
    {output 1045 maint_status {22}}
    {output 1050 maint_status {20 33}}
    {output 1055 maint_status {28}}
    {output 1060 maint_status {21 30}}
    {output 1065 maint_status {19}}
    {output 1070 maint_status {24 27 31}}
    {output 1075 maint_status {25}}
    {output 1080 maint_status {2 4-5 13}}
    {output 1085 maint_status {3 9 12 16-17}}
    {output 1090 maint_status {6-8 10-11 14-15}}
    {output 1115 maint_status {32}}
    {output 1590 maint_status {39}}
    {input 1275 pipe_maint_outcome_p3 {19}}
    {input 1390 pipe_maint_outcome_p3 {3-6}}
    {input 1415 pipe_maint_outcome_p3 {1}}
    {input 1430 pipe_maint_outcome_p3 {2}}
    {input 1460 pipe_maint_outcome_p3 {15}}
    {input 1465 pipe_maint_outcome_p3 {8-13}}
    {input 1475 pipe_maint_outcome_p3 {0}}
    {input 1490 pipe_maint_outcome_p3 {18}}
    {input 1530 pipe_maint_outcome_p3 {16}}
    {input 1535 pipe_maint_outcome_p3 {17}}
    {input 1555 pipe_maint_outcome_p3 {14}}
    {input 1590 pipe_maint_outcome_p3 {7}}
    {input 1020 pred_init_done {}}
    {input 1005 pred_maint_flush_done {}}
    {input 785 regs_maint_cmd {7}}
    {input 795 regs_maint_cmd {6}}
    {input 845 regs_maint_cmd {8-9}}
    {input 1000 regs_maint_cmd {10}}
    {input 1005 regs_maint_cmd {4-5 11-12 14-17}}
    {input 1010 regs_maint_cmd {13}}
    {input 1020 regs_maint_cmd {18-22 24-39 42-57 63}}
    {input 1025 regs_maint_cmd {23 40-41 58-59}}
    {input 1045 regs_maint_cmd {60 62}}
    {input 1050 regs_maint_cmd {61}}
    {input 1170 regs_maint_cmd {64}}
    {input 1365 regs_maint_cmd {0}}
    {input 1375 regs_maint_cmd {2-3}}
    {input 1390 regs_maint_cmd {1}}
    {input 1015 sampler_init_done {}}
    {input 1015 wbb_tracker_busy {0-10 12-14 16-29 32-36 38-43 45-49 53 56 60 62-63}}
    {input 1020 wbb_tracker_busy {58-59}}
    {input 1025 wbb_tracker_busy {15 30-31 37 50-52 54-55 61}}
    {input 1030 wbb_tracker_busy {11 44 57}}
    {input 910 wbb_tracker_error {19 31 40 47}}
    {input 915 wbb_tracker_error {0 3 9 11-14 22-23 27-29 36-38 41 44-46 48 50 52 57 59-60 63}}
    {input 920 wbb_tracker_error {2 5 20 62}}
    {input 930 wbb_tracker_error {21 25 53}}
    {input 935 wbb_tracker_error {1 4 6-7 10 15 18 24 30 32-35 39 42-43 49 56 58 61}}
    {input 940 wbb_tracker_error {8 16-17 26 51 54-55}}
    {input 525 wbb_tracker_freed {0-1 16-17 32-33 48-49}}
    {input 530 wbb_tracker_freed {9 25 41 57}}
    {input 535 wbb_tracker_freed {3-5 10 12-13 19-21 26 28-29 35-37 42 44-45 51-53 58 60-61}}
    {input 540 wbb_tracker_freed {2 18 34 50}}
    {input 545 wbb_tracker_freed {7 11 14-15 22-23 27 30-31 38-39 43 47 55 59 62-63}}
    {input 550 wbb_tracker_freed {6 8 24 40 46 54 56}}
  }
  sfl_mshr {
    {input 915 axi_mshr_accept_tag {0-1}}
    {input 925 axi_mshr_accept_tag {2-3}}
    {input 935 axi_mshr_accept_tag {4}}
    {input 945 axi_mshr_accept_tag {5}}
    {input 985 axi_mshr_accept_valid {}}
    {input 1170 axi_mshr_read_req_ready {}}
    {input 585 axi_mshr_read_rsp {522}}
    {input 590 axi_mshr_read_rsp {524}}
    {input 595 axi_mshr_read_rsp {521}}
    {input 615 axi_mshr_read_rsp {523}}
    {input 620 axi_mshr_read_rsp {525}}
    {input 660 axi_mshr_read_rsp {526}}
    {input 1135 axi_mshr_read_rsp {0}}
    {input 1140 axi_mshr_read_rsp {122 520}}
    {input 1165 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 376 382-383 391 395-398 401-402 408-411 413-414 418 423 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 485 489-490 494-495 497-500 505-506 518-519}}
    {input 1170 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
    {input 590 axi_mshr_read_rsp_valid {}}
    {input 875 data_mshr_fill_ready {}}
    {input 920 ingress_mshr_wdb_grant {}}
    {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
    {input 710 ingress_wdb_rdata {10-11 65-67}}
    {input 715 ingress_wdb_rdata {33-34}}
    {input 720 ingress_wdb_rdata {25 28-29 35}}
    {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
    {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
    {input 745 ingress_wdb_rdata {2}}
    {input 750 ingress_wdb_rdata {4}}
    {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
    {input 760 ingress_wdb_rdata {3}}
    {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
    {output 1030 mshr_any_free {}}
    {output 815 mshr_axi_read_req {9 17 20 25 30 43 47}}
    {output 820 mshr_axi_read_req {42 44-46}}
    {output 825 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-41}}
    {output 1095 mshr_axi_read_req_valid {}}
    {output 425 mshr_axi_read_rsp_ready {}}
    {output 1085 mshr_data_fill {530}}
    {output 1105 mshr_data_fill {524-529 531}}
    {output 1205 mshr_data_fill {0}}
    {output 1210 mshr_data_fill {362}}
    {output 1225 mshr_data_fill {7}}
    {output 1230 mshr_data_fill {474}}
    {output 1235 mshr_data_fill {169 249 269 346 392}}
    {output 1240 mshr_data_fill {9 15 235 335 485 493 497}}
    {output 1250 mshr_data_fill {2-5 370 435 463}}
    {output 1255 mshr_data_fill {1 6 49 55 73 79 163 322 354 378 386 396 410 460}}
    {output 1260 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 196 204 232 237 240 253-254 268 282 323 332 339 342 356 372 374 377 400 413 425 433 443 498 500}}
    {output 1265 mshr_data_fill {32 72 173 185 189 329-330 429 456 505}}
    {output 1270 mshr_data_fill {350}}
    {output 1275 mshr_data_fill {65 170 361 373 450 458 467 484}}
    {output 1280 mshr_data_fill {12-14 16-17 19 26 34 54 67 76 81 84 94 101 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 207 211-212 220 233 251 255 266 280 283-284 288 292 297 305 311 324 341 344 347-349 364 369 371 381 385 388 399 403-404 411 436 449 451-452 457 465 470 475 480 482 487 489 501 506 511-512 514 516}}
    {output 1285 mshr_data_fill {22-23 27 45 53 69 71 78 80 89 136-137 164 171-172 174 183 188 205 210 250 260 270 275 281 306 313 315 331 336-338 343 352 357-359 379 383 393 395 397-398 414 419 421 427 432 440-442 461 468 488}}
    {output 1290 mshr_data_fill {11 63 124 138 351 401 444 507}}
    {output 1300 mshr_data_fill {10 24 37 48 129 133 145 162 175 187 191 194 198 208 230 272 286-287 481 494}}
    {output 1305 mshr_data_fill {8 20 25 28-30 33 35-36 38-39 42-44 46-47 50-52 56-59 66 70 74-75 83 85-87 90-92 98 100 102 106 112 116-117 119-120 122 127-128 131 135 140 146 148-151 157 159 166-168 179-181 184 186 190 192-193 200 209 213-215 226-229 234 238-239 241-248 252 257-259 262-265 267 271 273-274 276 278 290-291 293-295 298-304 307-310 312 321 326-328 333-334 340 345 353 355 360 363 365-366 380 382 384 387 389-391 394 405-408 412 430 434 437 439 453-455 459 462 464 466 469 471-473 476-479 483 486 490-492 495-496 499 502-504 508-510 513 515 517-519}}
    {output 1310 mshr_data_fill {18 21 31 60 62 82 88 95-97 99 103-104 108 110-111 114 126 142 153 156 158 161 165 176 182 202 206 216-219 221-225 231 236 256 261 277 279 285 289 296 314 316-320 325 367-368 375-376 402 409 415-418 420 422-424 426 428 431 438 445-446}}
    {output 1315 mshr_data_fill {40 64 93 139 152 160 447-448}}
    {output 1555 mshr_data_fill {532}}
    {output 1605 mshr_data_fill {520-521 523}}
    {output 1610 mshr_data_fill {522}}
    {output 1240 mshr_freed {57}}
    {output 1255 mshr_freed {56}}
    {output 1260 mshr_freed {15 63}}
    {output 1265 mshr_freed {31 59}}
    {output 1270 mshr_freed {58}}
    {output 1275 mshr_freed {2}}
    {output 1280 mshr_freed {3 6}}
    {output 1285 mshr_freed {1 5}}
    {output 1290 mshr_freed {4 24}}
    {output 1295 mshr_freed {34 42-43 46 60-61}}
    {output 1300 mshr_freed {7 22-23 27 30 38 55}}
    {output 1305 mshr_freed {10-11 26 35 39 44 47}}
    {output 1310 mshr_freed {0 18-19 28-29 45 51 53-54}}
    {output 1315 mshr_freed {9 13-14 16 20-21 25 36 40 50 52 62}}
    {output 1320 mshr_freed {12 33 37 49}}
    {output 1325 mshr_freed {17 32 41}}
    {output 1330 mshr_freed {8}}
    {output 1340 mshr_freed {48}}
    {output 1145 mshr_ingress_wdb_free {1 4}}
    {output 1150 mshr_ingress_wdb_free {0 2}}
    {output 1155 mshr_ingress_wdb_free {3}}
    {output 1170 mshr_ingress_wdb_free {5}}
    {output 875 mshr_ingress_wdb_read {4}}
    {output 880 mshr_ingress_wdb_read {0-3}}
    {output 1345 mshr_ingress_wdb_read {5}}
    {output 1555 mshr_pipe_free_count {0}}
    {output 1565 mshr_pipe_free_count {2-3}}
    {output 1585 mshr_pipe_free_count {1 5}}
    {output 1590 mshr_pipe_free_count {4}}
    {output 1595 mshr_pipe_free_count {6}}
    {output 1090 mshr_pipe_free_index {2}}
    {output 1100 mshr_pipe_free_index {1}}
    {output 1120 mshr_pipe_free_index {0}}
    {output 1205 mshr_pipe_free_index {3}}
    {output 1210 mshr_pipe_free_index {5}}
    {output 1235 mshr_pipe_free_index {4}}
    {output 1475 mshr_pipe_join_ok_p3 {}}
    {output 405 mshr_pipe_lookup_p1 {22}}
    {output 430 mshr_pipe_lookup_p1 {1-6 8-9 11-12 14}}
    {output 435 mshr_pipe_lookup_p1 {0 13 15}}
    {output 440 mshr_pipe_lookup_p1 {7 10}}
    {output 445 mshr_pipe_lookup_p1 {20}}
    {output 475 mshr_pipe_lookup_p1 {21}}
    {output 500 mshr_pipe_lookup_p1 {19}}
    {output 575 mshr_pipe_lookup_p1 {18}}
    {output 600 mshr_pipe_lookup_p1 {17}}
    {output 635 mshr_pipe_lookup_p1 {16}}
    {output 965 mshr_rsp_fill_push {0-532}}
    {output 1025 mshr_rsp_fill_push {533}}
    {output 1150 mshr_rsp_fill_push_valid {}}
    {input 720 pipe_mshr_check_p2 {45}}
    {input 740 pipe_mshr_check_p2 {43}}
    {input 765 pipe_mshr_check_p2 {48}}
    {input 810 pipe_mshr_check_p2 {44}}
    {input 815 pipe_mshr_check_p2 {46}}
    {input 865 pipe_mshr_check_p2 {47}}
    {input 910 pipe_mshr_check_p2 {27}}
    {input 920 pipe_mshr_check_p2 {17 40}}
    {input 925 pipe_mshr_check_p2 {3 5 7 14 20 38}}
    {input 930 pipe_mshr_check_p2 {8 19 21 29 31 37 39}}
    {input 935 pipe_mshr_check_p2 {9}}
    {input 940 pipe_mshr_check_p2 {23 35}}
    {input 945 pipe_mshr_check_p2 {25-26}}
    {input 950 pipe_mshr_check_p2 {6 22 41}}
    {input 960 pipe_mshr_check_p2 {2 10-13 15-16 18 28 30 32-34 36 42}}
    {input 975 pipe_mshr_check_p2 {0}}
    {input 980 pipe_mshr_check_p2 {4}}
    {input 985 pipe_mshr_check_p2 {1 24}}
    {input 1065 pipe_mshr_check_p2 {50}}
    {input 1405 pipe_mshr_check_p2 {49}}
    {input 920 pipe_mshr_cmd_p3 {17}}
    {input 950 pipe_mshr_cmd_p3 {71}}
    {input 955 pipe_mshr_cmd_p3 {40-41 72}}
    {input 960 pipe_mshr_cmd_p3 {31 35 37 39 42-44 47 49 53 65 67-69}}
    {input 965 pipe_mshr_cmd_p3 {33 36 38 45-46 48 50-52 54-64 66 70}}
    {input 970 pipe_mshr_cmd_p3 {32 34}}
    {input 985 pipe_mshr_cmd_p3 {30}}
    {input 1010 pipe_mshr_cmd_p3 {23 28-29}}
    {input 1020 pipe_mshr_cmd_p3 {24-27}}
    {input 1030 pipe_mshr_cmd_p3 {0-4}}
    {input 1035 pipe_mshr_cmd_p3 {5-16}}
    {input 1245 pipe_mshr_cmd_p3 {79}}
    {input 1250 pipe_mshr_cmd_p3 {80}}
    {input 1260 pipe_mshr_cmd_p3 {74}}
    {input 1265 pipe_mshr_cmd_p3 {77}}
    {input 1270 pipe_mshr_cmd_p3 {73 78}}
    {input 1290 pipe_mshr_cmd_p3 {18}}
    {input 1295 pipe_mshr_cmd_p3 {76}}
    {input 1305 pipe_mshr_cmd_p3 {75}}
    {input 1320 pipe_mshr_cmd_p3 {21-22}}
    {input 1325 pipe_mshr_cmd_p3 {19}}
    {input 1330 pipe_mshr_cmd_p3 {20}}
    {input 415 pipe_mshr_lookup_p1 {4}}
    {input 425 pipe_mshr_lookup_p1 {0-1 3 5 7}}
    {input 430 pipe_mshr_lookup_p1 {51}}
    {input 435 pipe_mshr_lookup_p1 {50 52-53}}
    {input 440 pipe_mshr_lookup_p1 {2 6}}
    {input 465 pipe_mshr_lookup_p1 {54}}
    {input 470 pipe_mshr_lookup_p1 {9}}
    {input 475 pipe_mshr_lookup_p1 {8}}
    {input 505 pipe_mshr_lookup_p1 {15 17 19-20 23 25-26 30 42-43 46 48}}
    {input 510 pipe_mshr_lookup_p1 {11-13 21 24 28-29 45 47}}
    {input 515 pipe_mshr_lookup_p1 {10 18 22 27 31-32 36 39 44 49}}
    {input 520 pipe_mshr_lookup_p1 {16 38}}
    {input 525 pipe_mshr_lookup_p1 {14 34 37 41}}
    {input 530 pipe_mshr_lookup_p1 {33 35 40}}
    {input 660 pipe_mshr_lookup_p1 {55}}
    {input 1045 rsp_mshr_fill_freed {}}
  }
  sfl_partition_ctrl {
    {input 415 cfg {3}}
    {input 430 cfg {4}}
    {input 450 cfg {5}}
    {input 465 cfg {6}}
    {input 475 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {output 1220 part_flags {94 126}}
    {output 1230 part_flags {19 40}}
    {output 1235 part_flags {16 27 31-32 55-56 82 90 98 102 106 114 122 130 138}}
    {output 1240 part_flags {24 35 51 67 86 110 118 134 142}}
    {output 1245 part_flags {17-18 23 26 29 42-43 53 59 65 75 83 91 99 107 115 123 131 139 145 149 155 157 161 163 169 171 173 181 185 187 195 197 201 203}}
    {output 1250 part_flags {22 25 30 33-34 38 48 72 87 95 103 111 119 127 135 143-144 146-147 152-154 160 162 165 168 170 177-180 184 200 202}}
    {output 1255 part_flags {28 36 44 46-47 60 68-69 71 79 176 186 192}}
    {output 1260 part_flags {20 39 41 54 63-64 76 148 166 172 174 193 196}}
    {output 1265 part_flags {45 49 52 57 61 73-74 80 84 88 92 96 104 108 151 158-159 175 190-191 194 205 207}}
    {output 1270 part_flags {21 37 50 66 70 77 81 85 89 93 97 100-101 105 109 112 116 120-121 124-125 128-129 132-133 136-137 140-141 150 156 164 167 183 188 199 204}}
    {output 1275 part_flags {62 78 113 117 182 206}}
    {output 1280 part_flags {189 198}}
    {output 1290 part_flags {58}}
    {output 1525 part_flags {4}}
    {output 1535 part_flags {6}}
    {output 1540 part_flags {7}}
    {output 1545 part_flags {0-3 5 8-15}}
    {output 1040 part_regs_misses {220 348 476}}
    {output 1045 part_regs_misses {17 92 145 209}}
    {output 1050 part_regs_misses {13 49 87 113 177 205 215 269 329 333 337 343 393 397 457 461 465 471}}
    {output 1055 part_regs_misses {9 41 45 73 81 93 105 109 124 137 141 169 173 201 221 233 252 265 297 349 361 365 380 425 429 477 508}}
    {output 1060 part_regs_misses {0 28 64 76-77 79 86 128 156 204 214 241 284 301 332 342 412 460 470 489}}
    {output 1065 part_regs_misses {5 24 32 68 82-83 119 133 152 160 192 196-197 213 216 224 237 247 261 280 324-325 338 341 344 369 375 389 407-408 452-453 463 466-467 469 472 493 497 504 509}}
    {output 1070 part_regs_misses {3 7 11 23 37 65 69 71 75 80 85 88 96 101 120 125 131 135 139 151 165 184 195 199 203 207-208 210-211 229 253 263 267 273 279 287 293 327 331 335-336 339 351 357 376 381 391 395 401 415 421 440 455 459 464 479 485 491 503}}
    {output 1075 part_regs_misses {29-31 35 39 56 60 63 67 94-95 99 103 107-108 118 127 157-159 163 167 171 188 191 193 222-223 227 231 235-236 239 246 248 255 276 285-286 295 299 312 316 318-319 321 340 350 359 363-364 374 382-383 404 413-414 423 427 444 446-447 449 468 478 487-488 492 495 501 511}}
    {output 1080 part_regs_misses {12 22 25 43 62 66 72 78 100 117 121 126 140 150 153 190 194 206 217 228 242-243 254 264 268 278 281 311 320 322 328 334 345 356 370 372-373 377 392 396 406 409 436 439 441 448 450 456 462 473 484 498 500 502 505 510}}
    {output 1085 part_regs_misses {4 8 15 18-19 21 40 57 89-90 104 111-112 114-115 132 136 143 146-147 149 168 183 185 200 218 225 232 240 245 260 271 274-275 277 296 308 317 323 346 360 367-368 371 388 399 402-403 405 424 433 451 474 496}}
    {output 1090 part_regs_misses {1 16 55 74 97 129 144 189 219 249 272 300 305 313 347 353 400 445 475 481 499}}
    {output 1095 part_regs_misses {42 44 48 53-54 61 98 110 172 182 202 212 226 234 238 257 266 298 303 310 330 352 354 366 384-385 394 428 438 454 458 480 482 494}}
    {output 1100 part_regs_misses {2 10 14 36 70 84 91 106 122 130 138 142 164 170 175 178-179 181 198 250 256 258 270 292 304 306-307 309 326 355 362 378 386 398 420 426 431 434-435 437 483}}
    {output 1105 part_regs_misses {26 33 47 50 123 154 161 176 259 282-283 289 379 387 410-411 432 490 506}}
    {output 1110 part_regs_misses {27 51 116 155 288 416-417 507}}
    {output 1115 part_regs_misses {6 20 34 102 134 148 162 174 230 244 251 262 290 302 358 390 418 430}}
    {output 1120 part_regs_misses {46 186 291 314 419 442-443 486}}
    {output 1125 part_regs_misses {58-59 187}}
    {output 1130 part_regs_misses {38 166 180 294 315 422}}
    {output 1135 part_regs_misses {52}}
    {output 1010 part_regs_occupancy {37}}
    {output 1015 part_regs_occupancy {41 85 134 149 213 245}}
    {output 1020 part_regs_occupancy {8 104 136 165 168}}
    {output 1025 part_regs_occupancy {21 36 39 52 69 166 176 184-185 229 246}}
    {output 1030 part_regs_occupancy {5 9 13 22 40 51 53 70 77 101 103 105 117 126 141 160 181-182 192 205 232 249}}
    {output 1035 part_regs_occupancy {32 44-45 68 80 88 93 97 100 116 118 120 125 152 164 189 197 200 216 230 248 252}}
    {output 1040 part_regs_occupancy {6 20 33 38 61 67 96 108 112 122 131 150 157 167 169 175 196 214 221 224-225 228 231 236 243-244 253}}
    {output 1045 part_regs_occupancy {19 54 57 64 71-73 76 98 102 115 133 137 162 172-174 195 198 206 211 215 226 247 254}}
    {output 1050 part_regs_occupancy {3 7 10 35 42-43 47 58 75 89-90 99 111 128 135 142 161 177 186 188 201-202 233 237 239}}
    {output 1055 part_regs_occupancy {0 24 26 29 46 48 55-56 60 62 78 86 106 109 119 121 151 156 178 183 187 218 222 242 250}}
    {output 1060 part_regs_occupancy {4 25 74 84 107 129 132 138 143 154 158 199 219 238}}
    {output 1065 part_regs_occupancy {12 14-15 23 30 34 59 63 82 87 94 113 127 147-148 153 170 179-180 191 203 220 235 241 255}}
    {output 1070 part_regs_occupancy {1-2 49-50 65-66 79 110 123-124 140 144 163 171 193 204 208 217 227 234 240 251}}
    {output 1075 part_regs_occupancy {28 81 83 146 190 194 209-210}}
    {output 1080 part_regs_occupancy {16 18 91 114 130 207 212}}
    {output 1085 part_regs_occupancy {11 17 31 95 139 145 159 223}}
    {output 1090 part_regs_occupancy {27 92}}
    {output 1100 part_regs_occupancy {155}}
    {output 1020 part_regs_selectors {109}}
    {output 1025 part_regs_selectors {9 29 39 49 69 89 119 129 149}}
    {output 1030 part_regs_selectors {19 59 79 99 139 159}}
    {output 1050 part_regs_selectors {1 21 102 140}}
    {output 1055 part_regs_selectors {20 25 30-31 60-61 65 71 100 145}}
    {output 1060 part_regs_selectors {41 62 85 101 105 142}}
    {output 1065 part_regs_selectors {6 11 22 46 51 64 72 86 116 126 146}}
    {output 1070 part_regs_selectors {16 26 32 36 56 66 75-76 96 106 108 115 122 133 136 148 156}}
    {output 1075 part_regs_selectors {3 5 13 23-24 28 35 43 45 53 63 68 70 73 83 103-104 110 112-113 123 125 141 143-144 150-153 155}}
    {output 1080 part_regs_selectors {2 33 40 42 74 80 82 84 93 111 114 120}}
    {output 1085 part_regs_selectors {4 12 81 118 121 132 158}}
    {output 1090 part_regs_selectors {0 15 34 38 48 50 55 78 88 95 124 128 135 154}}
    {output 1095 part_regs_selectors {8 44 52 90 92 130 147}}
    {output 1100 part_regs_selectors {10 14 27 67 107 131 134}}
    {output 1105 part_regs_selectors {18 58 98 138}}
    {output 1110 part_regs_selectors {54 77 87 91 94 117 127}}
    {output 1115 part_regs_selectors {7 37 157}}
    {output 1120 part_regs_selectors {47}}
    {output 1125 part_regs_selectors {97 137}}
    {output 1135 part_regs_selectors {17 57}}
    {input 670 pipe_part_update_p3 {37-39}}
    {input 675 pipe_part_update_p3 {40}}
    {input 680 pipe_part_update_p3 {47-50}}
    {input 975 pipe_part_update_p3 {33-34}}
    {input 990 pipe_part_update_p3 {32 35}}
    {input 1005 pipe_part_update_p3 {43}}
    {input 1010 pipe_part_update_p3 {42 44}}
    {input 1015 pipe_part_update_p3 {41 45}}
    {input 1065 pipe_part_update_p3 {46 51}}
    {input 1155 pipe_part_update_p3 {36}}
    {input 1215 pipe_part_update_p3 {16}}
    {input 1235 pipe_part_update_p3 {18 24}}
    {input 1240 pipe_part_update_p3 {21}}
    {input 1250 pipe_part_update_p3 {26 31}}
    {input 1255 pipe_part_update_p3 {19}}
    {input 1260 pipe_part_update_p3 {30}}
    {input 1270 pipe_part_update_p3 {25}}
    {input 1275 pipe_part_update_p3 {27}}
    {input 1280 pipe_part_update_p3 {17 28-29}}
    {input 1285 pipe_part_update_p3 {23}}
    {input 1290 pipe_part_update_p3 {20}}
    {input 1295 pipe_part_update_p3 {22}}
    {input 1305 pipe_part_update_p3 {15}}
    {input 1315 pipe_part_update_p3 {10}}
    {input 1330 pipe_part_update_p3 {3}}
    {input 1340 pipe_part_update_p3 {13}}
    {input 1345 pipe_part_update_p3 {4 11}}
    {input 1350 pipe_part_update_p3 {2}}
    {input 1355 pipe_part_update_p3 {7}}
    {input 1360 pipe_part_update_p3 {14}}
    {input 1365 pipe_part_update_p3 {12}}
    {input 1370 pipe_part_update_p3 {0 6 8}}
    {input 1375 pipe_part_update_p3 {1}}
    {input 1380 pipe_part_update_p3 {5}}
    {input 1390 pipe_part_update_p3 {9}}
  }
  sfl_predictor {
    {input 435 cfg_live {69-70}}
    {input 480 cfg_live {66}}
    {input 505 cfg_live {68}}
    {input 515 cfg_live {65}}
    {input 520 cfg_live {64}}
    {input 540 cfg_live {67}}
    {input 875 cfg_live {33 48-49 51}}
    {input 880 cfg_live {32 38 40-41 43 57-59}}
    {input 885 cfg_live {16 19 35 46 50 56}}
    {input 890 cfg_live {0-1 3 6 8-9 11 18 24-27}}
    {input 895 cfg_live {14 17}}
    {input 905 cfg_live {34 52-53}}
    {input 910 cfg_live {36-37 42 44-45 54-55 60-61 63}}
    {input 915 cfg_live {20-21 29 39 47 62}}
    {input 920 cfg_live {2 4-5 10 12-13 22-23 28 31}}
    {input 925 cfg_live {7 15 30}}
    {input 935 maint_pred_flush {2}}
    {input 965 maint_pred_flush {0-1}}
    {input 950 pipe_pred_lookup_p1 {4-6}}
    {input 960 pipe_pred_lookup_p1 {0-3}}
    {input 995 pipe_pred_lookup_p1 {7}}
    {input 1370 pipe_pred_lookup_p1 {10}}
    {input 1460 pipe_pred_lookup_p1 {8}}
    {input 1495 pipe_pred_lookup_p1 {9}}
    {output 925 pred_err_event {88}}
    {output 955 pred_err_event {32-39 41-42}}
    {output 960 pred_err_event {40}}
    {output 1015 pred_err_event {89}}
    {output 1020 pred_err_event {0-31 43-87}}
    {output 960 pred_init_done {}}
    {output 975 pred_maint_flush_done {}}
    {output 410 pred_pipe_row_p2 {0}}
    {output 415 pred_pipe_row_p2 {1-2}}
    {output 420 pred_pipe_row_p2 {7}}
    {output 425 pred_pipe_row_p2 {8-9}}
    {output 485 pred_pipe_row_p2 {3-6}}
    {output 490 pred_pipe_row_p2 {10-11}}
    {output 890 pred_pipe_row_p2 {12-13}}
    {output 1005 pred_sampler_train_ready {}}
    {output 1460 pred_srrip_force {}}
    {input 1350 regs_pred_force_clear {}}
    {input 1040 sampler_pred_train {18}}
    {input 1085 sampler_pred_train {7-12}}
    {input 1105 sampler_pred_train {13}}
    {input 1110 sampler_pred_train {17}}
    {input 1135 sampler_pred_train {14 16}}
    {input 1190 sampler_pred_train {0-6}}
    {input 1195 sampler_pred_train {15}}
  }
  sfl_regs {
    {input 915 err_regs_status {53 80}}
    {input 920 err_regs_status {109}}
    {input 925 err_regs_status {27 50 77 110 113-114}}
    {input 935 err_regs_status {7 23 106 112 116 128}}
    {input 940 err_regs_status {26 55 70 73 76 91 115 119 125}}
    {input 945 err_regs_status {3 9-10 69 81 129}}
    {input 950 err_regs_status {1 25 47 51 63 67 72 78}}
    {input 955 err_regs_status {0 11 45 54 64 68 74 82 89 105}}
    {input 960 err_regs_status {4 44 46 49 52 60-61 66 75 94 108}}
    {input 965 err_regs_status {8 36 58 84 87 92 98 103-104 121 127}}
    {input 970 err_regs_status {18-19 57 59 85-86 95 97 100 122-123}}
    {input 975 err_regs_status {12 14 28 32 38 62 83 96 130}}
    {input 980 err_regs_status {2 33 48 65 79 90 93 101 107 111 126 131}}
    {input 985 err_regs_status {6 16 20 22 29 34 71 88 117 124}}
    {input 990 err_regs_status {5 15 17 21 31 42 118}}
    {input 995 err_regs_status {13 30 56}}
    {input 1000 err_regs_status {37 120}}
    {input 1005 err_regs_status {24 40-41 43 99 102}}
    {input 1010 err_regs_status {35 39}}
    {input 390 maint_status {39}}
    {input 865 maint_status {32}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17}}
    {input 900 maint_status {3-5 13}}
    {input 905 maint_status {2}}
    {input 910 maint_status {24-25 27 31}}
    {input 915 maint_status {19}}
    {input 925 maint_status {21 28 30}}
    {input 930 maint_status {20 33}}
    {input 935 maint_status {22}}
    {input 940 maint_status {26 37}}
    {input 945 maint_status {18 23 38}}
    {input 950 maint_status {29 34 36}}
    {input 955 maint_status {1}}
    {input 960 maint_status {35}}
    {input 985 maint_status {0}}
    {input 1000 maint_status {40}}
    {input 845 part_regs_misses {52}}
    {input 850 part_regs_misses {38 166 180 294 315 422}}
    {input 855 part_regs_misses {58 187}}
    {input 860 part_regs_misses {46 59 186 291 314 419 442-443 486}}
    {input 865 part_regs_misses {6 20 34 134 148 162 174 244 262 302 390 430}}
    {input 870 part_regs_misses {27 51 102 116 155 230 251 288 290 358 416-418}}
    {input 875 part_regs_misses {26 47 50 123 154 176 259 282-283 379 387 410-411 432 506-507}}
    {input 880 part_regs_misses {2 14 33 36 84 106 122 130 142 161 164 170 175 178-179 250 270 289 292 304 306-307 309 355 362 378 398 420 426 431 434-435 483 490}}
    {input 885 part_regs_misses {10 42 44 48 61 70 91 98 110 138 172 181-182 198 202 212 226 234 238 256-258 266 298 303 326 330 352 354 366 384-386 394 428 437-438 454 458 480 482 494}}
    {input 890 part_regs_misses {16 53-55 74 97 144 189 219 249 272 300 305 310 313 347 353 400 445 481 499}}
    {input 895 part_regs_misses {1 4 15 18-19 40 57 89-90 104 112 129 132 143 146-147 168 218 225 232 260 271 274-275 296 308 317 323 346 360 368 388 399 402-403 424 451 474-475 496}}
    {input 900 part_regs_misses {8 12 21-22 25 43 62 66 72 78 100 111 114-115 117 121 126 136 140 149-150 153 183 185 190 194 200 206 217 228 240 242-243 245 254 264 268 277-278 311 320 322 328 334 356 367 370-373 377 392 396 405-406 433 436 439 441 448 450 456 462 484 498 500 502 505}}
    {input 905 part_regs_misses {29-30 35 39 60 63 94 99 103 107-108 118 127 157-158 163 167 171 188 191 193 222-223 227 231 236 239 246 248 255 276 281 285-286 295 316 318-319 321 340 345 350 363-364 374 382-383 404 409 413-414 423 427 444 446-447 449 468 473 478 488 492 495 501 510-511}}
    {input 910 part_regs_misses {3 7 11 31 37 56 65 67 71 75 88 95 101 120 125 131 135 139 159 165 184 195 199 203 208 229 235 263 267 287 293 299 312 327 331 336 351 357 359 381 391 395 415 421 455 459 464 479 485 487 491 503}}
    {input 915 part_regs_misses {5 23-24 32 68-69 80 82-83 85 96 119 133 151-152 160 192 196-197 207 210-211 213 216 224 237 253 261 273 279-280 324-325 335 338-339 341 344 369 375-376 389 401 407-408 440 452-453 463 466-467 469 472 504 509}}
    {input 920 part_regs_misses {0 28 64 76-77 79 86 128 156 204 214 247 284 301 332 342 412 460 470 489 493 497}}
    {input 925 part_regs_misses {41 45 81 105 109 124 137 169 173 221 233 241 252 297 349 361 380 425 429 477 508}}
    {input 930 part_regs_misses {9 13 49 73 87 93 113 141 177 201 205 215 265 269 329 333 337 343 365 393 397 457 461 465 471}}
    {input 935 part_regs_misses {17 145 209}}
    {input 940 part_regs_misses {92 220 348 476}}
    {input 880 part_regs_occupancy {155}}
    {input 890 part_regs_occupancy {27}}
    {input 895 part_regs_occupancy {11 17 31 92 139 145 159 223}}
    {input 900 part_regs_occupancy {16 91 95 114 130 207}}
    {input 905 part_regs_occupancy {18 28 81 83 146 190 194 209-210 212}}
    {input 910 part_regs_occupancy {1-2 50 65-66 79 110 123-124 140 144 163 204 208 227 234 251}}
    {input 915 part_regs_occupancy {12 14-15 23 30 34 49 59 63 82 87 94 113 127 147-148 153 170-171 179 191 193 203 217 220 235 240-241 255}}
    {input 920 part_regs_occupancy {4 25 74 84 132 143 154 158 180 199 219}}
    {input 925 part_regs_occupancy {0 24 26 46 48 55-56 60 78 106-107 121 129 138 156 178 183 222 238 242}}
    {input 930 part_regs_occupancy {3 7 10 29 35 43 47 58 62 75 86 89-90 99 109 111 119 128 135 142 151 161 177 186-187 201 218 233 237 239 250}}
    {input 935 part_regs_occupancy {19 42 54 57 71-73 76 98 102 115 133 137 162 172-174 188 195 198 202 206 211 215 226 247 254}}
    {input 940 part_regs_occupancy {6 20 33 61 64 67 96 108 112 131 157 167 169 175 196 214 221 224-225 228 231 236 243-244 253}}
    {input 945 part_regs_occupancy {32 38 44-45 68 80 88 93 97 100 120 122 125 150 152 164 189 197 216 230 248 252}}
    {input 950 part_regs_occupancy {5 9 13 22 40 51 53 77 101 103 105 116 118 126 141 160 181 192 200 205 232 249}}
    {input 955 part_regs_occupancy {21 36 39 52 69-70 117 166 182 184-185 229 246}}
    {input 960 part_regs_occupancy {8 104 165 176}}
    {input 965 part_regs_occupancy {41 85 134 136 149 168 245}}
    {input 970 part_regs_occupancy {37 213}}
    {input 850 part_regs_selectors {17 57}}
    {input 855 part_regs_selectors {97 137}}
    {input 865 part_regs_selectors {37 47}}
    {input 870 part_regs_selectors {7 77 87 91 94 127 157}}
    {input 875 part_regs_selectors {18 54 58 98 117 138}}
    {input 880 part_regs_selectors {10 14 27 67 131 134}}
    {input 885 part_regs_selectors {44 52 107 147}}
    {input 890 part_regs_selectors {0 8 15 34 38 48 50 55 88 90 92 95 124 128 130 135 154}}
    {input 895 part_regs_selectors {4 12 78 81 118 132 158}}
    {input 900 part_regs_selectors {2 42 74 84 111 114 121}}
    {input 905 part_regs_selectors {3 5 13 23-24 33 40 43 45 53 63 68 70 73 80 82-83 93 104 110 112-113 120 125 141 143-144 150-153}}
    {input 910 part_regs_selectors {16 26 28 32 35-36 56 75-76 103 108 115 122-123 133 136 148 155-156}}
    {input 915 part_regs_selectors {6 11 22 46 51 64 66 72 86 96 106 116 126 146}}
    {input 920 part_regs_selectors {41 62 85 101 142}}
    {input 925 part_regs_selectors {20 25 30-31 60 65 71 105 145}}
    {input 930 part_regs_selectors {1 21 61 100 102 140}}
    {input 950 part_regs_selectors {59 79 139 159}}
    {input 955 part_regs_selectors {9 19 39 49 69 89 99 119 129}}
    {input 960 part_regs_selectors {29 109 149}}
    {input 1170 pipe_regs_commit_ack {}}
    {input 520 pred_srrip_force {}}
    {output 1045 regs_cfg {343}}
    {output 1060 regs_cfg {358}}
    {output 1075 regs_cfg {342 503}}
    {output 1080 regs_cfg {359 502 535}}
    {output 1085 regs_cfg {311 519}}
    {output 1090 regs_cfg {341 357 423 470-471 518 534}}
    {output 1095 regs_cfg {340 375 406 455 501}}
    {output 1100 regs_cfg {247 327}}
    {output 1105 regs_cfg {407}}
    {output 1110 regs_cfg {310 422 438-439 551}}
    {output 1115 regs_cfg {469 500}}
    {output 1120 regs_cfg {119 183 199 309 374}}
    {output 1125 regs_cfg {118 151 391 486}}
    {output 1130 regs_cfg {150 215 487}}
    {output 1135 regs_cfg {87 102 164 278-279 405 452}}
    {output 1140 regs_cfg {70 165 263}}
    {output 1145 regs_cfg {182 231 390 453 550}}
    {output 1150 regs_cfg {100-101 103 229 243 246 308 339 356 454 549 669}}
    {output 1155 regs_cfg {242 468 653}}
    {output 1160 regs_cfg {166-167 403-404 566 598 621 694 726}}
    {output 1165 regs_cfg {71 388 419-421 548 557 565 582 589 597 614 630 637 646 662 674 677 685 693 710 717 725 742 758 774 790 806}}
    {output 1170 regs_cfg {99 198 244 373 386-387 451 562 573 581 594 605 613 629 645 658 661 672 678 690 701 709 722 733 741 749 757 781 789}}
    {output 1175 regs_cfg {55 149 230 295 325-326 337-338 450 552 560 578 584 592 610 626 656 680 688 696 706 712 720 738 765 773 797 805}}
    {output 1180 regs_cfg {86 262 389 516-517 567-568 576 600 608 624 631 642 663-664 695 704 727-728 736 754 756 759 786 788 791}}
    {output 1185 regs_cfg {84-85 97-98 116-117 162 276-277 436-437 564 583 596 599 615 628 640 647-648 660 679 686 692 711 718 724 743 770 772 775 802 804 807}}
    {output 1190 regs_cfg {178 260 368 466-467 533 555 558 574 580 587 590 606 612 616 644 667 670 676 683 702 708 715 734 740 752 784}}
    {output 1195 regs_cfg {96 115 321 370-371 475 491 497-499 571 603 632 651 654 699 731 744 768 776 800}}
    {output 1200 regs_cfg {67 114 163 228 245 372 429 481 514 523 556 561 588 593 619-620 622 652 673 684 689 716 721 748 760 780 792}}
    {output 1205 regs_cfg {44 181 293 317 322-323 354-355 414 428 435 477-479 572 577 604 609 635-636 638 657 668 700 705 732 737 747 764 779 796}}
    {output 1210 regs_cfg {46 50 113 180 197 258 261 274-275 294 316 324 347 351 369 381 460-461 485 496 515 527-529 532 547 625 641 682 714 746 750 763 778 782 795}}
    {output 1215 regs_cfg {53 69 83 171 208 259 303 364 382-383 413 431 434 464-465 508 512-513 531 554 570 586 602 618 650 698 730 753 762 766 785 794 798}}
    {output 1220 regs_cfg {45 47-49 52 54 65 82 94 135 214 291 302 318 331 363 385 392-394 411 430 462-463 480 482 525-526 530 634 666 769 801}}
    {output 1225 regs_cfg {66 95 177 292 314-315 320 352-353 367 379 401 432 494-495 507 540 559 563 591 595 623 627 655 659 687 691 719 723 751 755 783 787}}
    {output 1230 regs_cfg {68 175 179 203 235 239 268-269 304 312-313 335-336 350 362 366 397-398 402 417-418 426-427 433 443 458 474 490 493 511 543 575 579 607 611 639 643 671 675 703 707 735 739 767 771 777 799 803}}
    {output 1235 regs_cfg {43 51 58 60 90 93 189 195 237-238 299 305-307 319 332 349 365 380 399-400 459 476 483-484 489 492 553 585 617 649 681 697 713 729 745 761 793}}
    {output 1240 regs_cfg {89 92 110 147-148 154 169 174 176 204 257 267 290 300-301 346 360 384 395-396 424-425 448-449 456-457 472-473 569 601 633 665}}
    {output 1245 regs_cfg {42 59 62-64 88 91 107 152-153 157 172-173 194 207 213 223 240-241 361 378 410 412 416 510 524 541-542}}
    {output 1250 regs_cfg {111 126 134 159 196 206 212 222 270-273 289 344-345 377 409 446-447 522 539}}
    {output 1255 regs_cfg {112 131 133 158 160-161 187 192-193 219 221 234 284 286-287 298 330 408 442 506 520-521}}
    {output 1260 regs_cfg {57 78 80-81 108-109 127 130 132 168 170 190-191 226-227 233 236 297 328 544 546}}
    {output 1265 regs_cfg {41 56 79 128 139 155 232 266 296 329 415 440-441 488 504-505 509 545}}
    {output 1270 regs_cfg {61 106 146 156 188 205 209 218 252 264 334 538}}
    {output 1275 regs_cfg {105 125 142 144 211 220 265 281 288 333 348 536-537}}
    {output 1280 regs_cfg {123-124 141 145 186 202 217 224-225 280 282 285 376 444-445}}
    {output 1285 regs_cfg {77 129 138 140}}
    {output 1290 regs_cfg {40 185 201 249 256}}
    {output 1295 regs_cfg {75 137 210 250}}
    {output 1300 regs_cfg {76 104 122 143 254 283}}
    {output 1305 regs_cfg {216}}
    {output 1310 regs_cfg {248}}
    {output 1315 regs_cfg {120-121 184 200 253 255}}
    {output 1320 regs_cfg {136 251}}
    {output 1325 regs_cfg {0}}
    {output 1330 regs_cfg {72-73}}
    {output 1335 regs_cfg {74}}
    {output 1365 regs_cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {output 1380 regs_cfg {8 12 16 20 24 28 32 34 36}}
    {output 1385 regs_cfg {10 14 18 22 26 30 38}}
    {output 1475 regs_cfg {1}}
    {output 1480 regs_cfg {2}}
    {output 1505 regs_cfg {7}}
    {output 1515 regs_cfg {6}}
    {output 1530 regs_cfg {5}}
    {output 1550 regs_cfg {4}}
    {output 1570 regs_cfg {3}}
    {output 1055 regs_cfg_live {15}}
    {output 1060 regs_cfg_live {4-5 7 10 12-13 22-23 28 30-31}}
    {output 1065 regs_cfg_live {2 20-21 29 47 62}}
    {output 1070 regs_cfg_live {36 39 42 44-45 54-55 60-61 63}}
    {output 1075 regs_cfg_live {34 37 52-53}}
    {output 1090 regs_cfg_live {0 3 6 8-9 11 14 17 25-27}}
    {output 1095 regs_cfg_live {1 16 18-19 24 35}}
    {output 1100 regs_cfg_live {38 40-41 43 46 50 56-58}}
    {output 1105 regs_cfg_live {32-33 48-49 51 59}}
    {output 1445 regs_cfg_live {67}}
    {output 1460 regs_cfg_live {64}}
    {output 1465 regs_cfg_live {65}}
    {output 1480 regs_cfg_live {68}}
    {output 1505 regs_cfg_live {66}}
    {output 1545 regs_cfg_live {69-70}}
    {output 790 regs_err_ctrl {20}}
    {output 810 regs_err_ctrl {21}}
    {output 815 regs_err_ctrl {16}}
    {output 820 regs_err_ctrl {23}}
    {output 825 regs_err_ctrl {18 24 26-28}}
    {output 830 regs_err_ctrl {22 25 29}}
    {output 850 regs_err_ctrl {30}}
    {output 860 regs_err_ctrl {19}}
    {output 990 regs_err_ctrl {0}}
    {output 995 regs_err_ctrl {14}}
    {output 1015 regs_err_ctrl {15}}
    {output 1105 regs_err_ctrl {3}}
    {output 1150 regs_err_ctrl {1 4 9-11}}
    {output 1160 regs_err_ctrl {6-7 12}}
    {output 1170 regs_err_ctrl {5 8}}
    {output 1190 regs_err_ctrl {2 13}}
    {output 1205 regs_err_ctrl {17}}
    {output 595 regs_maint_cmd {1}}
    {output 605 regs_maint_cmd {2-3}}
    {output 620 regs_maint_cmd {0}}
    {output 810 regs_maint_cmd {64}}
    {output 930 regs_maint_cmd {61}}
    {output 935 regs_maint_cmd {60 62}}
    {output 955 regs_maint_cmd {23 40-41}}
    {output 960 regs_maint_cmd {31 46 48-49 58-59 63}}
    {output 965 regs_maint_cmd {18-22 24-30 32-39 42-45 47 50-57}}
    {output 970 regs_maint_cmd {13}}
    {output 975 regs_maint_cmd {4-5 11 14-17}}
    {output 980 regs_maint_cmd {10 12}}
    {output 1135 regs_maint_cmd {8-9}}
    {output 1185 regs_maint_cmd {6}}
    {output 1195 regs_maint_cmd {7}}
    {output 1530 regs_pipe_commit_req {}}
    {output 630 regs_pred_force_clear {}}
    {input 950 sampler_regs_drops {14}}
    {input 955 sampler_regs_drops {7}}
    {input 960 sampler_regs_drops {9 20}}
    {input 965 sampler_regs_drops {10}}
    {input 975 sampler_regs_drops {15}}
    {input 980 sampler_regs_drops {5 11 19}}
    {input 985 sampler_regs_drops {4 16-17}}
    {input 990 sampler_regs_drops {6 8}}
    {input 995 sampler_regs_drops {1-2 25 27}}
    {input 1000 sampler_regs_drops {24 26}}
    {input 1005 sampler_regs_drops {3 12}}
    {input 1010 sampler_regs_drops {0}}
    {input 1015 sampler_regs_drops {21}}
    {input 1020 sampler_regs_drops {18 28 30-31}}
    {input 1025 sampler_regs_drops {13 23}}
    {input 1035 sampler_regs_drops {22}}
    {input 1040 sampler_regs_drops {29}}
  }
  sfl_sampler {
    {input 750 maint_sampler_rotate {}}
    {input 1040 pipe_sampler_access_p3 {4-6 9-34}}
    {input 1050 pipe_sampler_access_p3 {0-3 7}}
    {input 1060 pipe_sampler_access_p3 {35-44}}
    {input 1075 pipe_sampler_access_p3 {52}}
    {input 1085 pipe_sampler_access_p3 {8}}
    {input 1100 pipe_sampler_access_p3 {45 50-51}}
    {input 1110 pipe_sampler_access_p3 {46-49}}
    {input 1605 pipe_sampler_access_p3 {53}}
    {input 980 pred_sampler_train_ready {}}
    {output 965 sampler_init_done {}}
    {output 785 sampler_pred_train {15}}
    {output 790 sampler_pred_train {0-6}}
    {output 845 sampler_pred_train {14 16}}
    {output 875 sampler_pred_train {13 17}}
    {output 900 sampler_pred_train {7-12}}
    {output 940 sampler_pred_train {18}}
    {output 945 sampler_regs_drops {29}}
    {output 950 sampler_regs_drops {22}}
    {output 955 sampler_regs_drops {13 23}}
    {output 960 sampler_regs_drops {28 30}}
    {output 965 sampler_regs_drops {18 31}}
    {output 970 sampler_regs_drops {0 21}}
    {output 975 sampler_regs_drops {3 12}}
    {output 980 sampler_regs_drops {24 26}}
    {output 985 sampler_regs_drops {2 25}}
    {output 990 sampler_regs_drops {1 6 8 27}}
    {output 995 sampler_regs_drops {4 16-17}}
    {output 1000 sampler_regs_drops {5 11 19}}
    {output 1005 sampler_regs_drops {15}}
    {output 1015 sampler_regs_drops {10}}
    {output 1020 sampler_regs_drops {9 20}}
    {output 1025 sampler_regs_drops {7}}
    {output 1030 sampler_regs_drops {14}}
  }
  sfl_stash_rsp {
    {input 415 cfg {3}}
    {input 430 cfg {4}}
    {input 450 cfg {5}}
    {input 465 cfg {6}}
    {input 475 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 1030 data_rsp_push_p5 {520-532}}
    {input 1115 data_rsp_push_p5 {533}}
    {input 1495 data_rsp_push_p5 {258}}
    {input 1505 data_rsp_push_p5 {6 262}}
    {input 1515 data_rsp_push_p5 {514-515}}
    {input 1520 data_rsp_push_p5 {5 259 513}}
    {input 1525 data_rsp_push_p5 {257 261 399 414 433 445 516-519}}
    {input 1530 data_rsp_push_p5 {220 235 251 260 417 448}}
    {input 1535 data_rsp_push_p5 {7 250 403 434-435 453}}
    {input 1540 data_rsp_push_p5 {3 204-205 217 234 248 263 350 381 395 407 422 424 427 436 455 479-480 495}}
    {input 1545 data_rsp_push_p5 {2 219 335 371 374-375 412 419 440 442 464-465 494 510-511}}
    {input 1550 data_rsp_push_p5 {200 213 228 244-245 328 365 372 418 449 460 474 489 505 507}}
    {input 1555 data_rsp_push_p5 {203 229 232 237 240 253 337 339 354 383 385 392 398 404-405 420 428 439 450-451 458 470-473 485-487 501-504}}
    {input 1560 data_rsp_push_p5 {210-212 214 222 225-227 249 254 329 331 340-341 345 349 355-356 360 362 369-370 373 376-378 380 386-387 389 400-402 415-416 429-432 437 446-447}}
    {input 1565 data_rsp_push_p5 {129 131-132 134 201 206-208 215 230 236 238 457 459 463 478 488 493 497 509}}
    {input 1570 data_rsp_push_p5 {130 133 202 216 218 221 223 231 233 252 393-394 396-397 406 408-411 413 421 423 425-426 438 441 443-444 452 454 499}}
    {input 1575 data_rsp_push_p5 {0 90 125 135 209 224 239 242 246-247 255 321-326 466-467 481-482 496 498 512}}
    {input 1580 data_rsp_push_p5 {75 78-79 89 93-94 104 108-109 120 124 193-194 198 256 264-266 274-275 277-278 290-291 330 358 367 384 461-462 468 475 477 483 491-492}}
    {input 1585 data_rsp_push_p5 {4 195-197 241 243 336 338 343 346 351-353 361 366 368 379 382 388 391 456 469 476 484 490 500 506 508}}
    {input 1590 data_rsp_push_p5 {49 74 83 87-88 101 115 141-142 146 158-159 161 185-187 270 282-283 315-316 332-334 342 344 347-348 357 359 363-364 390}}
    {input 1595 data_rsp_push_p5 {57 80-81 95-96 110-111 113-114 116-119 126-127 162}}
    {input 1600 data_rsp_push_p5 {163 165 176 305 308-309}}
    {input 1605 data_rsp_push_p5 {50-52 72 77 137-138 166 177 181-182 271 306-307 310}}
    {input 1610 data_rsp_push_p5 {26 76 82 85 91-92 97 100 105-107 112 121-123 128 151-152 167 178-180 183 267 276 279 293 295-296 304 311 320 327}}
    {input 1615 data_rsp_push_p5 {41 140 144 147-148 150 156-157 170 174 188-189 192 268-269 280 286 288-289 292 294 299 301 314 317}}
    {input 1620 data_rsp_push_p5 {1 73 99 102-103 136 143 145 154-155 160 164 169 171-172 175 190-191 272-273 281 287 302-303 313 318-319}}
    {input 1625 data_rsp_push_p5 {14 20 28 98 139 149 153 168 173 184 199 284-285 297-298 300 312}}
    {input 1630 data_rsp_push_p5 {8 13 21 29 35-36 43-44 66-67}}
    {input 1635 data_rsp_push_p5 {59-60 84 86}}
    {input 1640 data_rsp_push_p5 {19 65}}
    {input 1645 data_rsp_push_p5 {12 34 61}}
    {input 1650 data_rsp_push_p5 {9 17-18 27 30-32 46-48 58 69}}
    {input 1655 data_rsp_push_p5 {15-16 23 33 38 42 45 62-64}}
    {input 1665 data_rsp_push_p5 {22 37 40 53-54 68 71}}
    {input 1670 data_rsp_push_p5 {55}}
    {input 1675 data_rsp_push_p5 {25 56}}
    {input 1680 data_rsp_push_p5 {11}}
    {input 1690 data_rsp_push_p5 {39}}
    {input 1695 data_rsp_push_p5 {10 24 70}}
    {input 855 data_rsp_push_valid_p5 {}}
    {input 955 mshr_rsp_fill_push {533}}
    {input 1015 mshr_rsp_fill_push {0-532}}
    {input 830 mshr_rsp_fill_push_valid {}}
    {input 435 pipe_rsp_opcode_p1 {0-2}}
    {input 455 pipe_rsp_partition_p1 {0}}
    {input 475 pipe_rsp_partition_p1 {1}}
    {input 490 pipe_rsp_partition_p1 {2}}
    {input 500 pipe_rsp_partition_p1 {3}}
    {input 1575 pipe_rsp_slot_release_p3 {}}
    {input 1295 pipe_rsp_slot_reserve_p0 {}}
    {output 940 rsp_err_event {87-88}}
    {output 960 rsp_err_event {85}}
    {output 1020 rsp_err_event {0-84 86}}
    {output 1045 rsp_err_event {89}}
    {output 1225 rsp_hit_slot_freed {}}
    {output 935 rsp_mshr_fill_freed {}}
    {output 1020 rsp_pipe_partition_p1 {3}}
    {output 1040 rsp_pipe_partition_p1 {2}}
    {output 1070 rsp_pipe_partition_p1 {1}}
    {output 1110 rsp_pipe_partition_p1 {0}}
    {output 1295 rsp_pipe_slot_available {}}
  }
  sfl_tag_pipe {
    {input 415 cfg {3}}
    {input 430 cfg {4}}
    {input 450 cfg {5}}
    {input 465 cfg {6}}
    {input 475 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 410 data_pipe_stall_req {}}
    {input 655 ingress_pipe_op_p0 {145}}
    {input 670 ingress_pipe_op_p0 {146}}
    {input 910 ingress_pipe_op_p0 {58}}
    {input 935 ingress_pipe_op_p0 {56}}
    {input 940 ingress_pipe_op_p0 {57}}
    {input 950 ingress_pipe_op_p0 {27}}
    {input 955 ingress_pipe_op_p0 {19}}
    {input 970 ingress_pipe_op_p0 {20-26}}
    {input 975 ingress_pipe_op_p0 {12-18}}
    {input 1005 ingress_pipe_op_p0 {11}}
    {input 1015 ingress_pipe_op_p0 {4-7}}
    {input 1030 ingress_pipe_op_p0 {8-10}}
    {input 1050 ingress_pipe_op_p0 {0-2}}
    {input 1065 ingress_pipe_op_p0 {28-53 139}}
    {input 1070 ingress_pipe_op_p0 {3}}
    {input 1090 ingress_pipe_op_p0 {141 144}}
    {input 1095 ingress_pipe_op_p0 {54-55}}
    {input 1110 ingress_pipe_op_p0 {101 109 143}}
    {input 1120 ingress_pipe_op_p0 {140}}
    {input 1125 ingress_pipe_op_p0 {142}}
    {input 1130 ingress_pipe_op_p0 {94-100 102-108}}
    {input 1190 ingress_pipe_op_p0 {138}}
    {input 1215 ingress_pipe_op_p0 {110-135 137}}
    {input 1220 ingress_pipe_op_p0 {136}}
    {input 1235 ingress_pipe_op_p0 {69-71 78-81}}
    {input 1245 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {input 1275 ingress_pipe_op_p0 {64}}
    {input 375 ingress_pipe_stall_req {}}
    {input 390 maint_status {39}}
    {input 865 maint_status {32}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17}}
    {input 900 maint_status {3-5 13}}
    {input 905 maint_status {2}}
    {input 910 maint_status {24-25 27 31}}
    {input 915 maint_status {19}}
    {input 925 maint_status {21 28 30}}
    {input 930 maint_status {20 33}}
    {input 935 maint_status {22}}
    {input 940 maint_status {26 37}}
    {input 945 maint_status {18 23 38}}
    {input 950 maint_status {29 34 36}}
    {input 955 maint_status {1}}
    {input 960 maint_status {35}}
    {input 985 maint_status {0}}
    {input 1000 maint_status {40}}
    {input 385 mshr_pipe_free_count {6}}
    {input 395 mshr_pipe_free_count {1 4-5}}
    {input 415 mshr_pipe_free_count {2}}
    {input 420 mshr_pipe_free_count {3}}
    {input 430 mshr_pipe_free_count {0}}
    {input 745 mshr_pipe_free_index {4}}
    {input 770 mshr_pipe_free_index {5}}
    {input 775 mshr_pipe_free_index {3}}
    {input 860 mshr_pipe_free_index {0}}
    {input 880 mshr_pipe_free_index {1}}
    {input 890 mshr_pipe_free_index {2}}
    {input 505 mshr_pipe_join_ok_p3 {}}
    {input 1345 mshr_pipe_lookup_p1 {16}}
    {input 1380 mshr_pipe_lookup_p1 {17}}
    {input 1405 mshr_pipe_lookup_p1 {18}}
    {input 1480 mshr_pipe_lookup_p1 {19}}
    {input 1505 mshr_pipe_lookup_p1 {21}}
    {input 1535 mshr_pipe_lookup_p1 {20}}
    {input 1540 mshr_pipe_lookup_p1 {7 10}}
    {input 1545 mshr_pipe_lookup_p1 {13 15}}
    {input 1550 mshr_pipe_lookup_p1 {0-1 3 5-6 8 11-12 14}}
    {input 1555 mshr_pipe_lookup_p1 {2 4 9}}
    {input 1580 mshr_pipe_lookup_p1 {22}}
    {input 435 part_flags {0-3 5 8-15}}
    {input 440 part_flags {7}}
    {input 445 part_flags {6}}
    {input 455 part_flags {4}}
    {input 695 part_flags {58}}
    {input 705 part_flags {62 117 182 189 198 206}}
    {input 710 part_flags {21 50 66 70 78 81 85 93 97 101 109 112-113 116 120-121 124-125 128-129 132-133 136-137 140-141 156 164 167 183 188 199 204}}
    {input 715 part_flags {37 45 49 52 73-74 77 80 84 88-89 92 96 100 104-105 108 150-151 158-159 175 190-191 194 205 207}}
    {input 720 part_flags {39 41 54 57 61 63-64 148 166 172 174 193 196}}
    {input 725 part_flags {20 28 36 44 46-47 60 68 71 76 79 176 186 192}}
    {input 730 part_flags {22 34 38 48 69 87 103 111 119 127 146 152 154 162 165 168 170 179 200 202}}
    {input 735 part_flags {17-18 23 25-26 30 33 42-43 53 65 72 83 91 95 99 107 115 123 131 135 139 143-145 147 149 153 155 160-161 163 169 171 173 177-178 180-181 184-185 187 195 197 201 203}}
    {input 740 part_flags {24 29 51 59 67 75 86 118 157}}
    {input 745 part_flags {16 31 35 55-56 82 90 98 102 106 110 114 122 130 134 138 142}}
    {input 750 part_flags {19 27 32 40}}
    {input 760 part_flags {94 126}}
    {output 325 pipe_data_cmd_p3 {49-74}}
    {output 340 pipe_data_cmd_p3 {40}}
    {output 345 pipe_data_cmd_p3 {33-39}}
    {output 355 pipe_data_cmd_p3 {48}}
    {output 360 pipe_data_cmd_p3 {41-47}}
    {output 380 pipe_data_cmd_p3 {78}}
    {output 395 pipe_data_cmd_p3 {75}}
    {output 415 pipe_data_cmd_p3 {76-77}}
    {output 425 pipe_data_cmd_p3 {25 31}}
    {output 435 pipe_data_cmd_p3 {14 22-23 87}}
    {output 445 pipe_data_cmd_p3 {21}}
    {output 460 pipe_data_cmd_p3 {32}}
    {output 630 pipe_data_cmd_p3 {16 18-19}}
    {output 635 pipe_data_cmd_p3 {20}}
    {output 640 pipe_data_cmd_p3 {17}}
    {output 740 pipe_data_cmd_p3 {15}}
    {output 795 pipe_data_cmd_p3 {13}}
    {output 815 pipe_data_cmd_p3 {24}}
    {output 885 pipe_data_cmd_p3 {80-83}}
    {output 890 pipe_data_cmd_p3 {0}}
    {output 895 pipe_data_cmd_p3 {79 84-85}}
    {output 915 pipe_data_cmd_p3 {86}}
    {output 945 pipe_data_cmd_p3 {1-12}}
    {output 950 pipe_data_cmd_p3 {26-30}}
    {output 670 pipe_err_event {89}}
    {output 815 pipe_err_event {1-5}}
    {output 830 pipe_err_event {23-26}}
    {output 850 pipe_err_event {45-84}}
    {output 855 pipe_err_event {43-44}}
    {output 860 pipe_err_event {86}}
    {output 865 pipe_err_event {28-31 88}}
    {output 870 pipe_err_event {0 7 16-22 27}}
    {output 875 pipe_err_event {6}}
    {output 885 pipe_err_event {8-10 33-36}}
    {output 895 pipe_err_event {32 37-38}}
    {output 915 pipe_err_event {39}}
    {output 965 pipe_err_event {85}}
    {output 1020 pipe_err_event {11-15 40-42 87}}
    {output 1105 pipe_ingress_hold {}}
    {output 445 pipe_ingress_outcome_p3 {9}}
    {output 520 pipe_ingress_outcome_p3 {10}}
    {output 530 pipe_ingress_outcome_p3 {6}}
    {output 555 pipe_ingress_outcome_p3 {8}}
    {output 580 pipe_ingress_outcome_p3 {7}}
    {output 630 pipe_ingress_outcome_p3 {16}}
    {output 640 pipe_ingress_outcome_p3 {4}}
    {output 680 pipe_ingress_outcome_p3 {5}}
    {output 710 pipe_ingress_outcome_p3 {3}}
    {output 790 pipe_ingress_outcome_p3 {2}}
    {output 810 pipe_ingress_outcome_p3 {1}}
    {output 850 pipe_ingress_outcome_p3 {0}}
    {output 930 pipe_ingress_outcome_p3 {11-15}}
    {output 395 pipe_maint_outcome_p3 {7}}
    {output 425 pipe_maint_outcome_p3 {14}}
    {output 445 pipe_maint_outcome_p3 {17}}
    {output 455 pipe_maint_outcome_p3 {16}}
    {output 495 pipe_maint_outcome_p3 {18}}
    {output 510 pipe_maint_outcome_p3 {0}}
    {output 515 pipe_maint_outcome_p3 {8-13}}
    {output 520 pipe_maint_outcome_p3 {15}}
    {output 550 pipe_maint_outcome_p3 {2}}
    {output 565 pipe_maint_outcome_p3 {1}}
    {output 590 pipe_maint_outcome_p3 {4-6}}
    {output 595 pipe_maint_outcome_p3 {3}}
    {output 705 pipe_maint_outcome_p3 {19}}
    {output 575 pipe_mshr_check_p2 {49}}
    {output 915 pipe_mshr_check_p2 {50}}
    {output 995 pipe_mshr_check_p2 {24}}
    {output 1000 pipe_mshr_check_p2 {1 4}}
    {output 1005 pipe_mshr_check_p2 {0}}
    {output 1020 pipe_mshr_check_p2 {2 10-13 18 28 30 32 34 42}}
    {output 1025 pipe_mshr_check_p2 {15-16 33 36}}
    {output 1030 pipe_mshr_check_p2 {6 22}}
    {output 1035 pipe_mshr_check_p2 {25-26 41}}
    {output 1040 pipe_mshr_check_p2 {23}}
    {output 1045 pipe_mshr_check_p2 {9 35}}
    {output 1050 pipe_mshr_check_p2 {8 21 29 37 39}}
    {output 1055 pipe_mshr_check_p2 {3 5 7 19 31 38}}
    {output 1060 pipe_mshr_check_p2 {14 17 20 40}}
    {output 1070 pipe_mshr_check_p2 {27}}
    {output 1115 pipe_mshr_check_p2 {47}}
    {output 1165 pipe_mshr_check_p2 {46}}
    {output 1175 pipe_mshr_check_p2 {44}}
    {output 1215 pipe_mshr_check_p2 {48}}
    {output 1240 pipe_mshr_check_p2 {43}}
    {output 1260 pipe_mshr_check_p2 {45}}
    {output 650 pipe_mshr_cmd_p3 {20}}
    {output 655 pipe_mshr_cmd_p3 {19}}
    {output 660 pipe_mshr_cmd_p3 {21-22}}
    {output 675 pipe_mshr_cmd_p3 {75}}
    {output 685 pipe_mshr_cmd_p3 {76}}
    {output 690 pipe_mshr_cmd_p3 {18}}
    {output 710 pipe_mshr_cmd_p3 {73 78}}
    {output 715 pipe_mshr_cmd_p3 {77}}
    {output 725 pipe_mshr_cmd_p3 {74}}
    {output 730 pipe_mshr_cmd_p3 {80}}
    {output 735 pipe_mshr_cmd_p3 {79}}
    {output 945 pipe_mshr_cmd_p3 {5-16}}
    {output 950 pipe_mshr_cmd_p3 {0-4}}
    {output 960 pipe_mshr_cmd_p3 {24-27}}
    {output 970 pipe_mshr_cmd_p3 {23 28-29}}
    {output 995 pipe_mshr_cmd_p3 {30}}
    {output 1010 pipe_mshr_cmd_p3 {32 34}}
    {output 1015 pipe_mshr_cmd_p3 {33 36 38}}
    {output 1020 pipe_mshr_cmd_p3 {31 35 37 45-46 48 50-52 54-64 66 70}}
    {output 1025 pipe_mshr_cmd_p3 {39-44 47 49 53 65 67-69 72}}
    {output 1030 pipe_mshr_cmd_p3 {71}}
    {output 1060 pipe_mshr_cmd_p3 {17}}
    {output 1320 pipe_mshr_lookup_p1 {55}}
    {output 1450 pipe_mshr_lookup_p1 {33 35 40}}
    {output 1455 pipe_mshr_lookup_p1 {14 34 41}}
    {output 1460 pipe_mshr_lookup_p1 {37}}
    {output 1465 pipe_mshr_lookup_p1 {10 16 18 22 27 31-32 36 38-39 44 49}}
    {output 1470 pipe_mshr_lookup_p1 {11 24 28}}
    {output 1475 pipe_mshr_lookup_p1 {12-13 15 17 19-21 23 25-26 29-30 42-43 45-48}}
    {output 1505 pipe_mshr_lookup_p1 {8}}
    {output 1510 pipe_mshr_lookup_p1 {9}}
    {output 1520 pipe_mshr_lookup_p1 {54}}
    {output 1540 pipe_mshr_lookup_p1 {6}}
    {output 1545 pipe_mshr_lookup_p1 {2 50 52-53}}
    {output 1550 pipe_mshr_lookup_p1 {51}}
    {output 1555 pipe_mshr_lookup_p1 {0 3}}
    {output 1560 pipe_mshr_lookup_p1 {1 5 7}}
    {output 1565 pipe_mshr_lookup_p1 {4}}
    {output 590 pipe_part_update_p3 {9}}
    {output 600 pipe_part_update_p3 {5}}
    {output 605 pipe_part_update_p3 {1}}
    {output 610 pipe_part_update_p3 {0 6 8}}
    {output 620 pipe_part_update_p3 {12 14}}
    {output 625 pipe_part_update_p3 {7}}
    {output 630 pipe_part_update_p3 {2}}
    {output 635 pipe_part_update_p3 {4 11}}
    {output 640 pipe_part_update_p3 {13}}
    {output 650 pipe_part_update_p3 {3}}
    {output 665 pipe_part_update_p3 {10}}
    {output 680 pipe_part_update_p3 {15}}
    {output 690 pipe_part_update_p3 {20 22}}
    {output 695 pipe_part_update_p3 {23}}
    {output 700 pipe_part_update_p3 {17 28-29}}
    {output 705 pipe_part_update_p3 {27}}
    {output 715 pipe_part_update_p3 {25}}
    {output 725 pipe_part_update_p3 {19 30}}
    {output 730 pipe_part_update_p3 {31}}
    {output 735 pipe_part_update_p3 {26}}
    {output 740 pipe_part_update_p3 {21}}
    {output 745 pipe_part_update_p3 {18 24}}
    {output 770 pipe_part_update_p3 {16}}
    {output 825 pipe_part_update_p3 {36}}
    {output 915 pipe_part_update_p3 {46 51}}
    {output 965 pipe_part_update_p3 {45}}
    {output 970 pipe_part_update_p3 {41-42}}
    {output 975 pipe_part_update_p3 {43-44}}
    {output 995 pipe_part_update_p3 {32 35}}
    {output 1005 pipe_part_update_p3 {33-34}}
    {output 1300 pipe_part_update_p3 {47 49-50}}
    {output 1305 pipe_part_update_p3 {48}}
    {output 1310 pipe_part_update_p3 {37-40}}
    {output 485 pipe_pred_lookup_p1 {9}}
    {output 520 pipe_pred_lookup_p1 {8}}
    {output 610 pipe_pred_lookup_p1 {10}}
    {output 985 pipe_pred_lookup_p1 {7}}
    {output 1020 pipe_pred_lookup_p1 {0-3}}
    {output 1030 pipe_pred_lookup_p1 {4-6}}
    {output 815 pipe_regs_commit_ack {}}
    {output 1545 pipe_rsp_opcode_p1 {1-2}}
    {output 1550 pipe_rsp_opcode_p1 {0}}
    {output 1480 pipe_rsp_partition_p1 {3}}
    {output 1490 pipe_rsp_partition_p1 {2}}
    {output 1510 pipe_rsp_partition_p1 {1}}
    {output 1525 pipe_rsp_partition_p1 {0}}
    {output 410 pipe_rsp_slot_release_p3 {}}
    {output 685 pipe_rsp_slot_reserve_p0 {}}
    {output 375 pipe_sampler_access_p3 {53}}
    {output 870 pipe_sampler_access_p3 {46-49}}
    {output 880 pipe_sampler_access_p3 {45 50-51}}
    {output 900 pipe_sampler_access_p3 {8}}
    {output 905 pipe_sampler_access_p3 {52}}
    {output 920 pipe_sampler_access_p3 {35-44}}
    {output 930 pipe_sampler_access_p3 {0-3 7}}
    {output 940 pipe_sampler_access_p3 {4-6 9-34}}
    {output 985 pipe_stall {}}
    {output 615 pipe_victim_req_p2 {195}}
    {output 655 pipe_victim_req_p2 {196}}
    {output 925 pipe_victim_req_p2 {197}}
    {output 995 pipe_victim_req_p2 {176}}
    {output 1000 pipe_victim_req_p2 {202}}
    {output 1040 pipe_victim_req_p2 {184}}
    {output 1055 pipe_victim_req_p2 {191}}
    {output 1060 pipe_victim_req_p2 {8 189}}
    {output 1065 pipe_victim_req_p2 {5 181}}
    {output 1070 pipe_victim_req_p2 {6 187-188 190}}
    {output 1075 pipe_victim_req_p2 {14 179}}
    {output 1080 pipe_victim_req_p2 {1-2 11-12}}
    {output 1085 pipe_victim_req_p2 {3 10 13 15 182 186}}
    {output 1090 pipe_victim_req_p2 {0 4 40 178 185}}
    {output 1095 pipe_victim_req_p2 {9 29 59 77 180}}
    {output 1100 pipe_victim_req_p2 {7 64 183}}
    {output 1105 pipe_victim_req_p2 {34 58 65 70 76}}
    {output 1110 pipe_victim_req_p2 {22 35 41 46 82}}
    {output 1115 pipe_victim_req_p2 {52 88-89 94}}
    {output 1120 pipe_victim_req_p2 {32 53 71 83 101}}
    {output 1125 pipe_victim_req_p2 {28 44 47 95 98}}
    {output 1130 pipe_victim_req_p2 {16 23 62 80}}
    {output 1135 pipe_victim_req_p2 {106}}
    {output 1140 pipe_victim_req_p2 {17 26 38 50 68 104 107 177}}
    {output 1145 pipe_victim_req_p2 {110}}
    {output 1150 pipe_victim_req_p2 {31 56 74 79 86 100}}
    {output 1155 pipe_victim_req_p2 {30 33 61 97}}
    {output 1160 pipe_victim_req_p2 {20 36 39 42-43 45 48 51 60 63 78 81 92}}
    {output 1165 pipe_victim_req_p2 {37 49 66-67 69 102 108-109 111}}
    {output 1170 pipe_victim_req_p2 {19 96 99 103 105}}
    {output 1175 pipe_victim_req_p2 {18 21 24-25 55 72-73 75}}
    {output 1180 pipe_victim_req_p2 {27 54 57 85 90 93}}
    {output 1185 pipe_victim_req_p2 {84 87 91}}
    {output 1190 pipe_victim_req_p2 {154}}
    {output 1195 pipe_victim_req_p2 {194}}
    {output 1200 pipe_victim_req_p2 {134}}
    {output 1205 pipe_victim_req_p2 {146}}
    {output 1210 pipe_victim_req_p2 {114 162}}
    {output 1215 pipe_victim_req_p2 {161}}
    {output 1220 pipe_victim_req_p2 {170}}
    {output 1225 pipe_victim_req_p2 {126 133 145 147 174}}
    {output 1230 pipe_victim_req_p2 {121 135 144 153 163 169}}
    {output 1235 pipe_victim_req_p2 {150 165 171}}
    {output 1240 pipe_victim_req_p2 {118 122 132 137 175}}
    {output 1245 pipe_victim_req_p2 {113 125 138 155 160 164 173 199}}
    {output 1250 pipe_victim_req_p2 {123 127 139 141 143 149 152 167 192}}
    {output 1255 pipe_victim_req_p2 {112 142 151 166 168 172 193}}
    {output 1260 pipe_victim_req_p2 {115-116 124 129}}
    {output 1265 pipe_victim_req_p2 {117 119 131 136}}
    {output 1270 pipe_victim_req_p2 {159}}
    {output 1275 pipe_victim_req_p2 {120 157}}
    {output 1280 pipe_victim_req_p2 {128 148 158 198}}
    {output 1285 pipe_victim_req_p2 {130 140 156 200}}
    {output 1295 pipe_victim_req_p2 {201}}
    {output 525 pipe_wbb_alloc_p3 {21-40}}
    {output 535 pipe_wbb_alloc_p3 {8-15}}
    {output 540 pipe_wbb_alloc_p3 {0 2-7}}
    {output 545 pipe_wbb_alloc_p3 {16-20 41}}
    {output 565 pipe_wbb_alloc_p3 {1}}
    {output 690 pipe_wbb_alloc_p3 {54}}
    {output 750 pipe_wbb_alloc_p3 {53}}
    {output 820 pipe_wbb_alloc_p3 {50-52}}
    {output 825 pipe_wbb_alloc_p3 {42 48}}
    {output 830 pipe_wbb_alloc_p3 {43}}
    {output 845 pipe_wbb_alloc_p3 {49}}
    {output 850 pipe_wbb_alloc_p3 {44}}
    {output 865 pipe_wbb_alloc_p3 {45-47}}
    {output 910 pipe_wbb_lookup_p1 {0-7}}
    {output 1185 pipe_wbb_lookup_p1 {50}}
    {output 1530 pipe_wbb_lookup_p1 {17 27}}
    {output 1535 pipe_wbb_lookup_p1 {37}}
    {output 1540 pipe_wbb_lookup_p1 {8 15 19 28}}
    {output 1545 pipe_wbb_lookup_p1 {12 14 18 21-24 26 29-30 38 41 43-46 48}}
    {output 1550 pipe_wbb_lookup_p1 {9-10 13 20 25 31 33 36 39-40 42 47}}
    {output 1555 pipe_wbb_lookup_p1 {11 16 49}}
    {output 1560 pipe_wbb_lookup_p1 {35}}
    {output 1565 pipe_wbb_lookup_p1 {34}}
    {output 1570 pipe_wbb_lookup_p1 {32}}
    {input 1090 pred_pipe_row_p2 {12-13}}
    {input 1490 pred_pipe_row_p2 {10-11}}
    {input 1495 pred_pipe_row_p2 {3-6}}
    {input 1555 pred_pipe_row_p2 {8-9}}
    {input 1560 pred_pipe_row_p2 {7}}
    {input 1565 pred_pipe_row_p2 {1-2}}
    {input 1570 pred_pipe_row_p2 {0}}
    {input 520 pred_srrip_force {}}
    {input 450 regs_pipe_commit_req {}}
    {input 875 rsp_pipe_partition_p1 {0}}
    {input 910 rsp_pipe_partition_p1 {1}}
    {input 940 rsp_pipe_partition_p1 {2}}
    {input 960 rsp_pipe_partition_p1 {3}}
    {input 685 rsp_pipe_slot_available {}}
    {input 400 victim_pipe_result_p3 {2}}
    {input 410 victim_pipe_result_p3 {24}}
    {input 450 victim_pipe_result_p3 {16}}
    {input 455 victim_pipe_result_p3 {15 17}}
    {input 460 victim_pipe_result_p3 {12}}
    {input 465 victim_pipe_result_p3 {19}}
    {input 475 victim_pipe_result_p3 {5 14 18}}
    {input 480 victim_pipe_result_p3 {6}}
    {input 490 victim_pipe_result_p3 {10}}
    {input 495 victim_pipe_result_p3 {13}}
    {input 500 victim_pipe_result_p3 {8}}
    {input 505 victim_pipe_result_p3 {9 11}}
    {input 510 victim_pipe_result_p3 {7}}
    {input 515 victim_pipe_result_p3 {4}}
    {input 740 victim_pipe_result_p3 {23}}
    {input 750 victim_pipe_result_p3 {20}}
    {input 780 victim_pipe_result_p3 {22}}
    {input 795 victim_pipe_result_p3 {21}}
    {input 975 victim_pipe_result_p3 {1}}
    {input 990 victim_pipe_result_p3 {0}}
    {input 1060 victim_pipe_result_p3 {3}}
    {input 525 wake {3-4 19-20 35-36 51-52}}
    {input 530 wake {12 28 44 60}}
    {input 535 wake {6-8 13 15-16 22-24 29 31-32 38-40 45 47-48 54-56 61 63-64}}
    {input 540 wake {5 21 37 53}}
    {input 545 wake {10 14 17-18 25-26 30 33-34 41-42 46 50 58 62 65-66}}
    {input 550 wake {9 11 27 43 49 57 59}}
    {input 640 wake {115}}
    {input 650 wake {75}}
    {input 655 wake {84 99}}
    {input 660 wake {79 100 104 108 116}}
    {input 665 wake {76 80-81 87-88 92 107 119}}
    {input 670 wake {67 83 85-86 95-96 103 112 117-118 120-121 129}}
    {input 675 wake {77-78 93 102 111 114}}
    {input 680 wake {74 89-90 94 97 106}}
    {input 685 wake {101 105 109-110 113 122 127-128}}
    {input 690 wake {91}}
    {input 695 wake {68 71-72}}
    {input 700 wake {70}}
    {input 705 wake {69 73}}
    {input 710 wake {125}}
    {input 715 wake {98}}
    {input 720 wake {82 126 130}}
    {input 725 wake {123}}
    {input 745 wake {124}}
    {input 750 wake {1}}
    {input 755 wake {0}}
    {input 950 wake {2}}
    {input 375 wbb_pipe_free {12}}
    {input 380 wbb_pipe_free {23}}
    {input 385 wbb_pipe_free {13 17}}
    {input 395 wbb_pipe_free {11 14-16 20 22}}
    {input 400 wbb_pipe_free {18-19 21}}
    {input 620 wbb_pipe_free {3-5}}
    {input 625 wbb_pipe_free {7}}
    {input 630 wbb_pipe_free {2}}
    {input 640 wbb_pipe_free {6}}
    {input 645 wbb_pipe_free {8-10}}
    {input 680 wbb_pipe_free {0}}
    {input 705 wbb_pipe_free {1}}
    {input 1295 wbb_pipe_lookup_p1 {0}}
    {input 1335 wbb_pipe_lookup_p1 {1}}
    {input 1360 wbb_pipe_lookup_p1 {2}}
    {input 1420 wbb_pipe_lookup_p1 {3}}
    {input 1450 wbb_pipe_lookup_p1 {5}}
    {input 1510 wbb_pipe_lookup_p1 {4}}
    {input 1530 wbb_pipe_lookup_p1 {6}}
  }
  sfl_victim_sel {
    {input 415 cfg {3}}
    {input 430 cfg {4}}
    {input 450 cfg {5}}
    {input 465 cfg {6}}
    {input 475 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 435 part_flags {0-3 5 8-15}}
    {input 440 part_flags {7}}
    {input 445 part_flags {6}}
    {input 455 part_flags {4}}
    {input 695 part_flags {58}}
    {input 705 part_flags {62 117 182 189 198 206}}
    {input 710 part_flags {21 50 66 70 78 81 85 93 97 101 109 112-113 116 120-121 124-125 128-129 132-133 136-137 140-141 156 164 167 183 188 199 204}}
    {input 715 part_flags {37 45 49 52 73-74 77 80 84 88-89 92 96 100 104-105 108 150-151 158-159 175 190-191 194 205 207}}
    {input 720 part_flags {39 41 54 57 61 63-64 148 166 172 174 193 196}}
    {input 725 part_flags {20 28 36 44 46-47 60 68 71 76 79 176 186 192}}
    {input 730 part_flags {22 34 38 48 69 87 103 111 119 127 146 152 154 162 165 168 170 179 200 202}}
    {input 735 part_flags {17-18 23 25-26 30 33 42-43 53 65 72 83 91 95 99 107 115 123 131 135 139 143-145 147 149 153 155 160-161 163 169 171 173 177-178 180-181 184-185 187 195 197 201 203}}
    {input 740 part_flags {24 29 51 59 67 75 86 118 157}}
    {input 745 part_flags {16 31 35 55-56 82 90 98 102 106 110 114 122 130 134 138 142}}
    {input 750 part_flags {19 27 32 40}}
    {input 760 part_flags {94 126}}
    {input 670 pipe_part_update_p3 {37-39}}
    {input 675 pipe_part_update_p3 {40}}
    {input 680 pipe_part_update_p3 {47-50}}
    {input 975 pipe_part_update_p3 {33-34}}
    {input 990 pipe_part_update_p3 {32 35}}
    {input 1005 pipe_part_update_p3 {43}}
    {input 1010 pipe_part_update_p3 {42 44}}
    {input 1015 pipe_part_update_p3 {41 45}}
    {input 1065 pipe_part_update_p3 {46 51}}
    {input 1155 pipe_part_update_p3 {36}}
    {input 1215 pipe_part_update_p3 {16}}
    {input 1235 pipe_part_update_p3 {18 24}}
    {input 1240 pipe_part_update_p3 {21}}
    {input 1250 pipe_part_update_p3 {26 31}}
    {input 1255 pipe_part_update_p3 {19}}
    {input 1260 pipe_part_update_p3 {30}}
    {input 1270 pipe_part_update_p3 {25}}
    {input 1275 pipe_part_update_p3 {27}}
    {input 1280 pipe_part_update_p3 {17 28-29}}
    {input 1285 pipe_part_update_p3 {23}}
    {input 1290 pipe_part_update_p3 {20}}
    {input 1295 pipe_part_update_p3 {22}}
    {input 1305 pipe_part_update_p3 {15}}
    {input 1315 pipe_part_update_p3 {10}}
    {input 1330 pipe_part_update_p3 {3}}
    {input 1340 pipe_part_update_p3 {13}}
    {input 1345 pipe_part_update_p3 {4 11}}
    {input 1350 pipe_part_update_p3 {2}}
    {input 1355 pipe_part_update_p3 {7}}
    {input 1360 pipe_part_update_p3 {14}}
    {input 1365 pipe_part_update_p3 {12}}
    {input 1370 pipe_part_update_p3 {0 6 8}}
    {input 1375 pipe_part_update_p3 {1}}
    {input 1380 pipe_part_update_p3 {5}}
    {input 1390 pipe_part_update_p3 {9}}
    {input 995 pipe_stall {}}
    {input 685 pipe_victim_req_p2 {201}}
    {input 695 pipe_victim_req_p2 {130 140 156}}
    {input 700 pipe_victim_req_p2 {128 148 158 198 200}}
    {input 705 pipe_victim_req_p2 {120}}
    {input 710 pipe_victim_req_p2 {157}}
    {input 715 pipe_victim_req_p2 {117 119 131 136 159}}
    {input 720 pipe_victim_req_p2 {115-116 129}}
    {input 725 pipe_victim_req_p2 {112 124 151 172 193}}
    {input 730 pipe_victim_req_p2 {123 127 141-143 149 152 166-168 192}}
    {input 735 pipe_victim_req_p2 {113 125 138-139 155 160 164 173}}
    {input 740 pipe_victim_req_p2 {118 122 132 175 199}}
    {input 745 pipe_victim_req_p2 {137 150 165 171}}
    {input 750 pipe_victim_req_p2 {121 144 163 169}}
    {input 755 pipe_victim_req_p2 {126 133 135 145 147 153 174}}
    {input 760 pipe_victim_req_p2 {170}}
    {input 765 pipe_victim_req_p2 {161}}
    {input 770 pipe_victim_req_p2 {114}}
    {input 775 pipe_victim_req_p2 {146 162}}
    {input 780 pipe_victim_req_p2 {134}}
    {input 785 pipe_victim_req_p2 {194}}
    {input 790 pipe_victim_req_p2 {154}}
    {input 795 pipe_victim_req_p2 {84 87 91}}
    {input 800 pipe_victim_req_p2 {54 57 90 93}}
    {input 805 pipe_victim_req_p2 {18 21 25 27 55 72-73 85}}
    {input 810 pipe_victim_req_p2 {19 24 75 96 99 103 105}}
    {input 815 pipe_victim_req_p2 {37 49 66-67 69 102 108-109 111}}
    {input 820 pipe_victim_req_p2 {20 36 39 42-43 45 48 51 60 63 78 81 92}}
    {input 825 pipe_victim_req_p2 {33 61 97}}
    {input 830 pipe_victim_req_p2 {30-31 56 74 79 86 100}}
    {input 840 pipe_victim_req_p2 {17 26 38 50 68 107 110 177}}
    {input 845 pipe_victim_req_p2 {104 106}}
    {input 850 pipe_victim_req_p2 {16 62}}
    {input 855 pipe_victim_req_p2 {23 28 44 80 95 98}}
    {input 860 pipe_victim_req_p2 {32 47 53 71 83 101}}
    {input 865 pipe_victim_req_p2 {52 94}}
    {input 870 pipe_victim_req_p2 {22 35 41 46 82 88-89}}
    {input 875 pipe_victim_req_p2 {34 58 65 76}}
    {input 880 pipe_victim_req_p2 {7 64 70 183}}
    {input 885 pipe_victim_req_p2 {29 59 77}}
    {input 890 pipe_victim_req_p2 {0 4 9 40 178 180 185}}
    {input 895 pipe_victim_req_p2 {3 10 13 15 182}}
    {input 900 pipe_victim_req_p2 {1 11 186}}
    {input 905 pipe_victim_req_p2 {2 12 14 179}}
    {input 910 pipe_victim_req_p2 {6 187-188 190}}
    {input 915 pipe_victim_req_p2 {181}}
    {input 920 pipe_victim_req_p2 {5 8 189}}
    {input 925 pipe_victim_req_p2 {191}}
    {input 940 pipe_victim_req_p2 {184}}
    {input 980 pipe_victim_req_p2 {202}}
    {input 985 pipe_victim_req_p2 {176}}
    {input 1055 pipe_victim_req_p2 {197}}
    {input 1330 pipe_victim_req_p2 {196}}
    {input 1365 pipe_victim_req_p2 {195}}
    {output 920 victim_pipe_result_p3 {3}}
    {output 995 victim_pipe_result_p3 {0}}
    {output 1005 victim_pipe_result_p3 {1}}
    {output 1185 victim_pipe_result_p3 {21}}
    {output 1205 victim_pipe_result_p3 {22}}
    {output 1230 victim_pipe_result_p3 {20}}
    {output 1240 victim_pipe_result_p3 {23}}
    {output 1465 victim_pipe_result_p3 {4}}
    {output 1470 victim_pipe_result_p3 {7}}
    {output 1475 victim_pipe_result_p3 {9 11}}
    {output 1480 victim_pipe_result_p3 {8}}
    {output 1485 victim_pipe_result_p3 {13}}
    {output 1490 victim_pipe_result_p3 {10}}
    {output 1500 victim_pipe_result_p3 {6}}
    {output 1505 victim_pipe_result_p3 {5 14 18}}
    {output 1515 victim_pipe_result_p3 {19}}
    {output 1520 victim_pipe_result_p3 {12}}
    {output 1525 victim_pipe_result_p3 {15}}
    {output 1530 victim_pipe_result_p3 {16-17}}
    {output 1570 victim_pipe_result_p3 {24}}
    {output 1580 victim_pipe_result_p3 {2}}
  }
  sfl_wbb {
    {input 1160 axi_wbb_write_req_ready {}}
    {input 730 axi_wbb_write_rsp {5}}
    {input 740 axi_wbb_write_rsp {4}}
    {input 750 axi_wbb_write_rsp {2 6}}
    {input 755 axi_wbb_write_rsp {3}}
    {input 770 axi_wbb_write_rsp {1}}
    {input 955 axi_wbb_write_rsp {0}}
    {input 745 axi_wbb_write_rsp_valid {}}
    {input 935 data_wbb_data_p5 {589}}
    {input 1030 data_wbb_data_p5 {584-588}}
    {input 1365 data_wbb_data_p5 {8-71}}
    {input 1605 data_wbb_data_p5 {322}}
    {input 1610 data_wbb_data_p5 {326}}
    {input 1620 data_wbb_data_p5 {6 323 577 579}}
    {input 1625 data_wbb_data_p5 {5 284 299 315 321 324-325 481 509 512 578 580-583}}
    {input 1630 data_wbb_data_p5 {7 463 467 471 478 486 497-499 517}}
    {input 1635 data_wbb_data_p5 {2 268-269 283 298 314 476 488 491 500 504 574}}
    {input 1640 data_wbb_data_p5 {3 264 277 281 292 308-309 312 392 399 429 436 438 445 459 462 482-483 506 513 519 524 528-529 538 543-544 553 558-559 569 571 575}}
    {input 1645 data_wbb_data_p5 {267 274 276 278 286 289 296 301 304 313 317-318 327 401 403 414 418 435 439 447 449 456 466 468-469 479-480 484 492-493 495-496 503 510-511 514-515 522 534-537 549-551 566-568}}
    {input 1650 data_wbb_data_p5 {193 195-196 198 270-272 275 291 293 300 302 393 395 404-405 409 413 419-420 424 426 433-434 437 440-442 444 450-451 453 458 470 485 494 501 518 521 523 542 552 557 561 565 573}}
    {input 1655 data_wbb_data_p5 {0 194 197 266 280 282 285 287 290 297 316 319 385-390 457 461 464-465 472-475 477 487 489-490 502 505 507-508 516 527 563}}
    {input 1660 data_wbb_data_p5 {139 142-143 153-154 157-158 168 172-173 184 188-189 199 257-258 262 265 273 279 288 294-295 303 320 328-330 338-339 341-342 354-355 394 422 431 448 460 525-526 530-532 539 541 545-547 554-556 560 562 570 572 576}}
    {input 1665 data_wbb_data_p5 {205-206 210 225 249-251 260-261 305-307 310-311 402 406-408 410 415-417 421 423 425 430 432 443 446 452 455 520 533 564}}
    {input 1670 data_wbb_data_p5 {4 138 145 147 151-152 159-160 165 175 177-179 181-183 222-223 334 346-347 379-380 396 400 412 427 540 548}}
    {input 1675 data_wbb_data_p5 {113-114 116 174 190 201 227 230 240 259 369 372-373 397-398 411 428 454}}
    {input 1680 data_wbb_data_p5 {90 121 140 144 146 149 155-156 161 164 169-171 176 180 185 191-192 202 215-216 226 229 231 242-244 331 335 340 343-344 353 356-360 370-371 374-375 384 391}}
    {input 1685 data_wbb_data_p5 {105 115 136 141 186 204 208 211-212 214 218-221 233-235 238 241 245-247 252-253 256 332-333 345 350 352 363 365 378 381}}
    {input 1690 data_wbb_data_p5 {1 78 92 162 166-167 187 200 203 207 209 213 217 224 228 232 237 239 248 254-255 263 336-337 349 351 361-362 364 366-368 376 382-383}}
    {input 1695 data_wbb_data_p5 {72 77 85 93 99 107-108 123-124 131 137 163 236 377}}
    {input 1700 data_wbb_data_p5 {83-84 98 130 148 150 348}}
    {input 1705 data_wbb_data_p5 {76 100 125}}
    {input 1710 data_wbb_data_p5 {79 81 87 91 95-97 109-111 122 126-127 129 133}}
    {input 1715 data_wbb_data_p5 {73 80 82 94 101 106 112 117 128 132}}
    {input 1720 data_wbb_data_p5 {102 119}}
    {input 1725 data_wbb_data_p5 {75 86 104 118 120 135}}
    {input 1730 data_wbb_data_p5 {89}}
    {input 1735 data_wbb_data_p5 {88 134}}
    {input 1740 data_wbb_data_p5 {74 103}}
    {input 1115 pipe_wbb_alloc_p3 {45-47}}
    {input 1130 pipe_wbb_alloc_p3 {44}}
    {input 1135 pipe_wbb_alloc_p3 {49}}
    {input 1150 pipe_wbb_alloc_p3 {43}}
    {input 1155 pipe_wbb_alloc_p3 {42 48}}
    {input 1160 pipe_wbb_alloc_p3 {50-52}}
    {input 1230 pipe_wbb_alloc_p3 {53}}
    {input 1290 pipe_wbb_alloc_p3 {54}}
    {input 1420 pipe_wbb_alloc_p3 {1}}
    {input 1435 pipe_wbb_alloc_p3 {16-20 41}}
    {input 1440 pipe_wbb_alloc_p3 {0 2-7}}
    {input 1445 pipe_wbb_alloc_p3 {8-15}}
    {input 1455 pipe_wbb_alloc_p3 {40}}
    {input 1460 pipe_wbb_alloc_p3 {21-39}}
    {input 415 pipe_wbb_lookup_p1 {32 34}}
    {input 420 pipe_wbb_lookup_p1 {35}}
    {input 425 pipe_wbb_lookup_p1 {16 49}}
    {input 430 pipe_wbb_lookup_p1 {10-11 13 20 25 33 36 39-40 42 47}}
    {input 435 pipe_wbb_lookup_p1 {9 12 18 21-24 26 29-31 38 41 43-45 48}}
    {input 440 pipe_wbb_lookup_p1 {8 14-15 19 28 46}}
    {input 445 pipe_wbb_lookup_p1 {37}}
    {input 450 pipe_wbb_lookup_p1 {17 27}}
    {input 800 pipe_wbb_lookup_p1 {50}}
    {input 1070 pipe_wbb_lookup_p1 {0-1 3-7}}
    {input 1075 pipe_wbb_lookup_p1 {2}}
    {output 1235 wbb_any_free {}}
    {output 1015 wbb_axi_write_req {630}}
    {output 1020 wbb_axi_write_req {626-629 631}}
    {output 1180 wbb_axi_write_req {0-583}}
    {output 1215 wbb_axi_write_req {592}}
    {output 1220 wbb_axi_write_req {584-585 587 593-624}}
    {output 1225 wbb_axi_write_req {586 588-591 625}}
    {output 1450 wbb_axi_write_req_valid {}}
    {output 1280 wbb_pipe_free {1}}
    {output 1300 wbb_pipe_free {0}}
    {output 1335 wbb_pipe_free {8-10}}
    {output 1340 wbb_pipe_free {6}}
    {output 1355 wbb_pipe_free {2 7}}
    {output 1360 wbb_pipe_free {3-5}}
    {output 1580 wbb_pipe_free {21}}
    {output 1585 wbb_pipe_free {11 14-16 18-20 22}}
    {output 1595 wbb_pipe_free {13 17}}
    {output 1600 wbb_pipe_free {23}}
    {output 1605 wbb_pipe_free {12}}
    {output 450 wbb_pipe_lookup_p1 {6}}
    {output 475 wbb_pipe_lookup_p1 {4}}
    {output 535 wbb_pipe_lookup_p1 {5}}
    {output 565 wbb_pipe_lookup_p1 {3}}
    {output 620 wbb_pipe_lookup_p1 {2}}
    {output 645 wbb_pipe_lookup_p1 {1}}
    {output 685 wbb_pipe_lookup_p1 {0}}
    {output 950 wbb_tracker_busy {11 44 57}}
    {output 955 wbb_tracker_busy {15 30-31 37 50-52 54-55 61}}
    {output 960 wbb_tracker_busy {58}}
    {output 965 wbb_tracker_busy {0-10 12-14 16-29 32-36 38-43 45-49 53 56 59-60 62-63}}
    {output 1040 wbb_tracker_error {8 17 54}}
    {output 1045 wbb_tracker_error {1 4 7 10 15-16 18 26 30 32-33 35 39 42-43 49 51 55-56 61}}
    {output 1050 wbb_tracker_error {6 21 24-25 34 53 58}}
    {output 1060 wbb_tracker_error {2 62}}
    {output 1065 wbb_tracker_error {3 5 12-14 20 23 27-29 36-38 41 45-46 48 52 59 63}}
    {output 1070 wbb_tracker_error {0 9 11 19 22 31 40 44 47 50 57 60}}
    {output 1430 wbb_tracker_freed {8 24 40}}
    {output 1435 wbb_tracker_freed {6-7 14-15 22-23 30-31 38-39 46-47 54-56 62-63}}
    {output 1440 wbb_tracker_freed {11 27 43 59}}
    {output 1445 wbb_tracker_freed {2-5 10 12-13 18-21 26 29 34-35 37 42 50-51 58 61}}
    {output 1450 wbb_tracker_freed {9 25 28 36 41 44-45 52-53 60}}
    {output 1455 wbb_tracker_freed {0-1 16-17 33 48-49 57}}
    {output 1460 wbb_tracker_freed {32}}
  }
}
# END GENERATED BUDGETS

# PART BUDGETS
# The parts of a large unit, each laid out as its own top, get a generated
# block per unit here (make pnr-part-budgets).
set part_port_budgets {}
# BEGIN GENERATED PART BUDGETS sfl_mshr
# Written by syn/port_budget.py --parent sfl_mshr from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_fill_engine {
  {input 585 axi_mshr_read_rsp {522}}
  {input 590 axi_mshr_read_rsp {524}}
  {input 595 axi_mshr_read_rsp {521}}
  {input 615 axi_mshr_read_rsp {523}}
  {input 620 axi_mshr_read_rsp {525}}
  {input 660 axi_mshr_read_rsp {526}}
  {input 1135 axi_mshr_read_rsp {0}}
  {input 1140 axi_mshr_read_rsp {122 520}}
  {input 1165 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 376 382-383 391 395-398 401-402 408-411 413-414 418 423 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 485 489-490 494-495 497-500 505-506 518-519}}
  {input 1170 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
  {input 590 axi_mshr_read_rsp_valid {}}
  {input 875 data_mshr_fill_ready {}}
  {output 410 fill_table_claim_f0 {6}}
  {output 765 fill_table_claim_f0 {5}}
  {output 790 fill_table_claim_f0 {4}}
  {output 795 fill_table_claim_f0 {2}}
  {output 825 fill_table_claim_f0 {0-1 3}}
  {output 1005 fill_table_release_f5 {2}}
  {output 1010 fill_table_release_f5 {0-1}}
  {output 1015 fill_table_release_f5 {3-5}}
  {output 1055 fill_table_release_f5 {6}}
  {output 575 fill_table_write_f3 {6}}
  {output 1035 fill_table_write_f3 {4-5}}
  {output 1045 fill_table_write_f3 {2}}
  {output 1065 fill_table_write_f3 {1}}
  {output 1070 fill_table_write_f3 {0 3}}
  {output 945 fill_target_read_addr_f1 {0}}
  {output 955 fill_target_read_addr_f1 {1}}
  {output 960 fill_target_read_addr_f1 {2}}
  {output 975 fill_target_read_addr_f1 {3-6}}
  {output 990 fill_target_read_addr_f1 {8}}
  {output 995 fill_target_read_addr_f1 {7}}
  {output 410 fill_target_read_en_f1 {}}
  {input 920 ingress_mshr_wdb_grant {}}
  {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
  {input 710 ingress_wdb_rdata {10-11 65-67}}
  {input 715 ingress_wdb_rdata {33-34}}
  {input 720 ingress_wdb_rdata {25 28-29 35}}
  {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
  {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
  {input 745 ingress_wdb_rdata {2}}
  {input 750 ingress_wdb_rdata {4}}
  {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {input 760 ingress_wdb_rdata {3}}
  {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {output 425 mshr_axi_read_rsp_ready {}}
  {output 1085 mshr_data_fill {530}}
  {output 1105 mshr_data_fill {524-529 531}}
  {output 1205 mshr_data_fill {0}}
  {output 1210 mshr_data_fill {362}}
  {output 1225 mshr_data_fill {7}}
  {output 1230 mshr_data_fill {474}}
  {output 1235 mshr_data_fill {169 249 269 346 392}}
  {output 1240 mshr_data_fill {9 15 235 335 485 493 497}}
  {output 1250 mshr_data_fill {2-5 370 435 463}}
  {output 1255 mshr_data_fill {1 6 49 55 73 79 163 322 354 378 386 396 410 460}}
  {output 1260 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 196 204 232 237 240 253-254 268 282 323 332 339 342 356 372 374 377 400 413 425 433 443 498 500}}
  {output 1265 mshr_data_fill {32 72 173 185 189 329-330 429 456 505}}
  {output 1270 mshr_data_fill {350}}
  {output 1275 mshr_data_fill {65 170 361 373 450 458 467 484}}
  {output 1280 mshr_data_fill {12-14 16-17 19 26 34 54 67 76 81 84 94 101 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 207 211-212 220 233 251 255 266 280 283-284 288 292 297 305 311 324 341 344 347-349 364 369 371 381 385 388 399 403-404 411 436 449 451-452 457 465 470 475 480 482 487 489 501 506 511-512 514 516}}
  {output 1285 mshr_data_fill {22-23 27 45 53 69 71 78 80 89 136-137 164 171-172 174 183 188 205 210 250 260 270 275 281 306 313 315 331 336-338 343 352 357-359 379 383 393 395 397-398 414 419 421 427 432 440-442 461 468 488}}
  {output 1290 mshr_data_fill {11 63 124 138 351 401 444 507}}
  {output 1300 mshr_data_fill {10 24 37 48 129 133 145 162 175 187 191 194 198 208 230 272 286-287 481 494}}
  {output 1305 mshr_data_fill {8 20 25 28-30 33 35-36 38-39 42-44 46-47 50-52 56-59 66 70 74-75 83 85-87 90-92 98 100 102 106 112 116-117 119-120 122 127-128 131 135 140 146 148-151 157 159 166-168 179-181 184 186 190 192-193 200 209 213-215 226-229 234 238-239 241-248 252 257-259 262-265 267 271 273-274 276 278 290-291 293-295 298-304 307-310 312 321 326-328 333-334 340 345 353 355 360 363 365-366 380 382 384 387 389-391 394 405-408 412 430 434 437 439 453-455 459 462 464 466 469 471-473 476-479 483 486 490-492 495-496 499 502-504 508-510 513 515 517-519}}
  {output 1310 mshr_data_fill {18 21 31 60 62 82 88 95-97 99 103-104 108 110-111 114 126 142 153 156 158 161 165 176 182 202 206 216-219 221-225 231 236 256 261 277 279 285 289 296 314 316-320 325 367-368 375-376 402 409 415-418 420 422-424 426 428 431 438 445-446}}
  {output 1315 mshr_data_fill {40 64 93 139 152 160 447-448}}
  {output 1555 mshr_data_fill {532}}
  {output 1605 mshr_data_fill {520-521 523}}
  {output 1610 mshr_data_fill {522}}
  {output 1240 mshr_freed {57}}
  {output 1255 mshr_freed {56}}
  {output 1260 mshr_freed {15 63}}
  {output 1265 mshr_freed {31 59}}
  {output 1270 mshr_freed {58}}
  {output 1275 mshr_freed {2}}
  {output 1280 mshr_freed {3 6}}
  {output 1285 mshr_freed {1 5}}
  {output 1290 mshr_freed {4 24}}
  {output 1295 mshr_freed {34 42-43 46 60-61}}
  {output 1300 mshr_freed {7 22-23 27 30 38 55}}
  {output 1305 mshr_freed {10-11 26 35 39 44 47}}
  {output 1310 mshr_freed {0 18-19 28-29 45 51 53-54}}
  {output 1315 mshr_freed {9 13-14 16 20-21 25 36 40 50 52 62}}
  {output 1320 mshr_freed {12 33 37 49}}
  {output 1325 mshr_freed {17 32 41}}
  {output 1330 mshr_freed {8}}
  {output 1340 mshr_freed {48}}
  {output 1145 mshr_ingress_wdb_free {1 4}}
  {output 1150 mshr_ingress_wdb_free {0 2}}
  {output 1155 mshr_ingress_wdb_free {3}}
  {output 1170 mshr_ingress_wdb_free {5}}
  {output 875 mshr_ingress_wdb_read {4}}
  {output 880 mshr_ingress_wdb_read {0-3}}
  {output 1345 mshr_ingress_wdb_read {5}}
  {output 965 mshr_rsp_fill_push {0-532}}
  {output 1025 mshr_rsp_fill_push {533}}
  {output 1150 mshr_rsp_fill_push_valid {}}
  {input 1045 rsp_mshr_fill_freed {}}
  {input 550 table_fill_entries {1649 1715 2045 2111}}
  {input 555 table_fill_entries {461 527 593 1121 1187 1648 1714 1847 2044 2110}}
  {input 560 table_fill_entries {64-65 131 526 659 989 1055 1120 1186 1517 1781 1913 1979 2705}}
  {input 565 table_fill_entries {130 460 592 658 1054 1253 1583 1846 1978 2176-2177 2243 2573 2639 2771 3101 3167 3232-3233 3761 4157}}
  {input 570 table_fill_entries {197 329 725 857 988 1319 1516 1582 1780 1912 2048 2242 2638 2704 2770 3166 3299 3760 3827 4223}}
  {input 575 table_fill_entries {2 263 395 791 856 923 992 1058 1252 1318 1385 1451 2309 2312 2441 2572 2837 2969 3035 3100 3104 3236 3298 3302 3365 3629 3632 3698 3826 3893 3896 4025 4028 4156 4222}}
  {input 580 table_fill_entries {68 196 200 262 328 332 394 464 596 724 728 790 860 922 1124 1256 1384 1388 1450 1520 1586 1652 1718 1784 1916 2180 2313 2375 2507 2708 2840 2903 2906 3034 3237 3368 3431 3434 3500 3695 3764 3897 3959 4091 4094 4160}}
  {input 585 table_fill_entries {3 69 134 201 266 333 398 465 530 597 662-663 729 794 861 926 993 1125 1190 1257 1322 1389 1454 1521 1653 1719 1785 1850 1917 1982 2049 2114 2181 2246 2308 2374 2378 2440 2444-2445 2506 2510 2576-2577 2642-2643 2709 2774-2775 2836 2841 2902 2907 2968 2972-2973 3038 3105 3170 3303 3364 3369 3430 3435 3497 3501 3563 3566 3628 3633 3694 3699 3765 3830-3831 3892 3958 3962 4024 4029 4090 4095 4161}}
  {input 590 table_fill_entries {1 67 135 265 267 331 399 531 795 927 1059 1123 1191 1323 1387 1455 1587 1851 1983 2115 2247 2379 2511 3039 3171 3562 3567 3963}}
  {input 595 table_fill_entries {1057 1321 2113 2179 2245 2377 2443 2509 2575 2641 2707 2773 2839 2905 3037 3103 3235 3367 3496 3499 3565 3631 3763 3961}}
  {input 600 table_fill_entries {133 199 1255 1651 1783 1915 2047 2311 2971 3169 3301 3433 3697 3829 4027 4159}}
  {input 605 table_fill_entries {397 463 1189 1453 1519 1585 1717 1849 1981 3234 3762 3894-3895 4093}}
  {input 610 table_fill_entries {2178 2310 2442 2574 2640 2706 2772 2838 2970 3036 3102 3168 3300 3366 3498 3564 3630 3696 3828 3960 4026 4092 4158}}
  {input 615 table_fill_entries {132 264 396 529 595 661 727 793 859 925 991 1188 1320 1452 2112 2244 2376 2508 2904 3432}}
  {input 620 table_fill_entries {594 660 792 924 990 1782 1848}}
  {input 625 table_fill_entries {528 1056}}
  {input 630 table_fill_entries {0 198 330 462 1254 1386 1518 1716 1980}}
  {input 635 table_fill_entries {726 858 1584 1650 1914}}
  {input 640 table_fill_entries {1122}}
  {input 645 table_fill_entries {66 2046}}
  {input 910 table_fill_entries {733 2317 2319 2713 2845 3109 3901}}
  {input 915 table_fill_entries {7 9 21 72-73 80-87 139 153 204-205 207 212-219 271 273 336-337 344-351 403 405 468-469 471 476-483 535 537 549 600-601 608-615 667 669 681 732 740-747 799 864-865 872-879 931 933 945 996-997 1004-1011 1063 1065 1128-1129 1136-1143 1195 1197 1260-1261 1268-1275 1327 1329 1393 1400-1407 1459 1461 1524-1525 1532-1539 1591 1593 1656-1657 1664-1671 1723 1725 1737 1788-1789 1791 1796-1803 1855 1857 1920-1921 1928-1935 1987 1989 2052-2053 2060-2067 2119 2121 2133 2185 2192-2199 2251 2265 2316 2324-2331 2383 2449 2456-2463 2515 2517 2529 2581 2588-2595 2647 2649 2661 2720-2727 2779 2781 2793 2844 2852-2859 2911 2913 2925 2977 2984-2991 3043 3045 3057 3108 3116-3123 3175 3177 3240-3241 3248-3255 3307 3309 3321 3373 3380-3387 3439 3441 3505 3507 3512-3519 3571 3636-3637 3644-3651 3703 3717 3769 3776-3783 3835 3837 3849 3900 3908-3915 3967 3969 4032-4033 4035 4040-4047 4099 4101 4113 4165 4172-4179}}
  {input 920 table_fill_entries {6 14-20 70-71 75 138 146-152 202-203 270 278-285 335 339 402 410-417 467 534 542-548 598-599 603 607 666 674-680 730-731 735-737 739 798 801 806-813 862-863 867 930 938-944 994-995 999-1001 1062 1070-1077 1127 1131 1194 1202-1209 1258-1259 1263 1326 1334-1341 1391-1392 1395 1458 1466-1473 1523 1527 1590 1598-1605 1654-1655 1659 1722 1730-1736 1786-1787 1792-1794 1854 1862-1869 1919 1923 1986 1994-2001 2050-2051 2055 2118 2126-2132 2182-2184 2187 2250 2253 2258-2264 2314-2315 2382 2385 2390-2397 2446-2448 2451 2514 2522-2528 2578-2580 2583 2646 2654-2660 2710-2712 2715 2719 2778 2786-2792 2842-2843 2847 2910 2918-2924 2974-2976 2979 3042 3050-3056 3106-3107 3111 3174 3182-3189 3238-3239 3243 3306 3314-3320 3370-3372 3375 3438 3446-3453 3503-3504 3570 3578-3585 3634-3635 3639 3702 3705 3710-3716 3766-3768 3771 3834 3842-3848 3898-3899 3903 3907 3966 3974-3981 4030-4031 4098 4106-4112 4162-4164 4167}}
  {input 925 table_fill_entries {4-5 11-13 76-77 136-137 141-143 210 268-269 274-275 334 340-342 400-401 406-407 466 472-473 532-533 538 540-541 664-665 670-672 738 796-797 868-871 928-929 1060-1061 1068-1069 1126 1132-1134 1192-1193 1200-1201 1264-1265 1324-1325 1332-1333 1390 1396-1399 1456-1457 1465 1522 1528-1529 1588-1589 1596-1597 1660-1661 1720-1721 1728-1729 1852-1853 1860 1918 1924-1925 1984-1985 1992-1993 2056-2057 2059 2116-2117 2124-2125 2188-2189 2248-2249 2256-2257 2320-2321 2380-2381 2388 2452-2453 2512-2513 2520-2521 2584-2587 2644-2645 2652-2653 2716-2718 2776-2777 2784-2785 2848-2849 2908-2909 2980-2981 3040-3041 3049 3112-3113 3172-3173 3179 3244-3245 3304-3305 3376-3377 3436-3437 3445 3502 3508-3511 3568-3569 3573 3577 3640-3641 3700-3701 3707 3709 3772-3773 3775 3832-3833 3840-3841 3906 3964-3965 4036-4037 4096-4097 4102 4105 4168-4169}}
  {input 930 table_fill_entries {10 79 144-145 208-209 211 539 604 606 934-935 1002-1003 1135 1266-1267 1462-1464 1530-1531 1663 1795 2191 2455 3048 3115 3178 3310-3311 3442-3444 3576 3643 3706 3708 3970-3971 4039 4103-4104}}
  {input 935 table_fill_entries {78 343 408-409 605 673 802 804-805 936-937 1067 1330-1331 1594-1595 1662 1726-1727 1858-1859 1861 1927 1990-1991 2058 2190 2254-2255 2322 2386 2389 2454 2519 2650-2651 2783 2914 2916-2917 3046-3047 3114 3180-3181 3246 3313 3642 3839 3904-3905 3972-3973 4038 4170}}
  {input 940 table_fill_entries {474-475 803 1066 1926 2123 2323 2387 2850-2851 2915 2982-2983 3247 3312 3378-3379 3574-3575 3774 4171}}
  {input 945 table_fill_entries {276-277 1198-1199 2122 2518 2782 3838}}
  {input 1055 table_fill_entries {22-26 28-40 42-52 55-58 60 62 93 96-97 107 119-120 125 127 129 154 156-157 160-163 165-167 169-171 174-178 181 184 187 190 192 194 221 224-225 228-230 234 238-239 245-246 248-249 251-252 254-255 257 259 261 286-290 292 294-296 299-302 304-306 308 310-315 317 319 322 324-325 327 357 359 363-364 369 373 375 382 384 389 392 418-422 424 426-428 430-445 449 451-454 456-457 459 489 491 495 512-514 516 521 524 550-554 556-557 560-564 566-567 569-581 583-584 586 588-589 591 648 682-683 685-686 688 692-696 698-699 702-703 705-713 715-716 718 720-721 723 750 755 767 770 774 780 814-818 820-828 830-831 833-845 847-848 850 852-853 855 912 946-950 952-960 962-963 965-967 969-971 973 975-977 979-980 982 984-985 987 1034 1040 1044 1078-1119 1210-1211 1213-1214 1216-1221 1223-1232 1235-1238 1241-1243 1245 1249-1250 1278 1281 1288 1300 1305-1306 1310 1312-1314 1317 1342-1364 1366-1370 1372-1377 1380-1382 1431 1437 1444-1445 1449 1474-1475 1477-1493 1495-1497 1499-1507 1509-1512 1514-1515 1542 1560 1564 1574 1579 1606-1629 1631-1647 1696 1738 1740-1742 1744 1747 1749 1751-1752 1754-1755 1757 1759-1761 1763-1770 1773-1774 1776-1779 1805 1809 1811-1812 1814 1816 1819 1822 1824 1828 1837-1838 1841 1870-1874 1876-1906 1908-1911 1941 1973 2002-2034 2037-2043 2101-2102 2134-2138 2140-2141 2144-2152 2154-2161 2163 2167-2170 2172-2175 2205 2219 2228 2230-2232 2237 2266-2270 2272-2273 2276-2283 2286-2291 2293 2295 2299 2302 2304-2307 2337 2350-2351 2360 2362-2364 2366-2367 2369 2398-2402 2404 2406-2407 2410-2423 2425 2427 2429 2431-2432 2434 2436 2438 2469 2471 2474-2475 2490 2492 2494 2496 2501 2503 2505 2530-2534 2536 2540 2542-2557 2559 2561 2563-2566 2568 2601 2603-2605 2607 2624 2626 2628 2633 2635-2637 2662-2666 2668-2669 2672-2676 2678-2679 2681-2687 2689-2693 2695-2696 2698 2700-2701 2703 2760 2794-2798 2800-2801 2804-2806 2808 2810-2811 2813-2819 2821-2825 2827-2828 2830 2832-2833 2835 2873 2892 2926-2930 2932-2940 2942-2943 2945-2957 2959-2960 2962 2964-2965 2967 3024 3058-3062 3064-3072 3074-3075 3077-3089 3091-3092 3094 3096-3097 3099 3156 3190-3231 3322-3341 3343 3345-3346 3348-3353 3356-3358 3360-3361 3363 3408 3410 3413 3420-3421 3425 3428 3454-3478 3480-3485 3487-3490 3492-3493 3495 3545 3552 3557 3560 3586-3605 3607-3618 3620-3624 3626-3627 3672 3685 3691 3718-3741 3743-3759 3808 3850 3854-3859 3861 3863-3864 3866-3867 3869 3871-3873 3876-3878 3880-3881 3883-3886 3888 3890-3891 3917-3919 3926 3928 3931 3934 3936 3940-3941 3945 3948 3953 3955 3982-4004 4006-4018 4020-4023 4071 4085 4114-4118 4120-4139 4141-4146 4148-4153 4155 4185 4206 4213 4220}}
  {input 1060 table_fill_entries {8 27 41 53-54 59 61 63 74 88-92 94-95 98-106 108-118 121-124 126 128 140 155 158-159 164 168 172-173 179-180 182-183 185-186 188-189 191 193 195 206 220 222-223 226-227 231-233 235-237 240-244 247 250 253 256 258 260 272 291 293 297-298 303 307 309 316 318 320-321 323 326 338 352-356 358 360-362 365-368 370-372 374 376-381 383 385-388 390-391 393 404 423 425 429 446-448 450 455 458 470 484-488 490 492-494 496-511 515 517-520 522-523 525 536 555 558-559 565 568 582 585 587 590 602 616-647 649-657 668 684 687 689-691 697 700-701 704 714 717 719 722 734 748-749 751-754 756-766 768-769 771-773 775-779 781-789 800 819 829 832 846 849 851 854 866 880-911 913-921 932 951 961 964 968 972 974 978 981 983 986 998 1012-1033 1035-1039 1041-1043 1045-1053 1064 1130 1144-1185 1196 1212 1215 1222 1233-1234 1239-1240 1244 1246-1248 1251 1262 1276-1277 1279-1280 1282-1287 1289-1299 1301-1304 1307-1309 1311 1315-1316 1328 1365 1371 1378-1379 1383 1394 1408-1430 1432-1436 1438-1443 1446-1448 1460 1476 1494 1498 1508 1513 1526 1540-1541 1543-1559 1561-1563 1565-1573 1575-1578 1580-1581 1592 1630 1658 1672-1695 1697-1713 1724 1739 1743 1745-1746 1748 1750 1753 1756 1758 1762 1771-1772 1775 1790 1804 1806-1808 1810 1813 1815 1817-1818 1820-1821 1823 1825-1827 1829-1836 1839-1840 1842-1845 1856 1875 1907 1922 1936-1940 1942-1972 1974-1977 1988 2035-2036 2054 2068-2100 2103-2109 2120 2139 2142-2143 2153 2162 2164-2166 2171 2186 2200-2204 2206-2218 2220-2227 2229 2233-2236 2238-2241 2252 2271 2274-2275 2284-2285 2292 2294 2296-2298 2300-2301 2303 2318 2332-2336 2338-2349 2352-2359 2361 2365 2368 2370-2373 2384 2403 2405 2408-2409 2424 2426 2428 2430 2433 2435 2437 2439 2450 2464-2468 2470 2472-2473 2476-2489 2491 2493 2495 2497-2500 2502 2504 2516 2535 2537-2539 2541 2558 2560 2562 2567 2569-2571 2582 2596-2600 2602 2606 2608-2623 2625 2627 2629-2632 2634 2648 2667 2670-2671 2677 2680 2688 2694 2697 2699 2702 2714 2728-2759 2761-2769 2780 2799 2802-2803 2807 2809 2812 2820 2826 2829 2831 2834 2846 2860-2872 2874-2891 2893-2901 2912 2931 2941 2944 2958 2961 2963 2966 2978 2992-3023 3025-3033 3044 3063 3073 3076 3090 3093 3095 3098 3110 3124-3155 3157-3165 3176 3242 3256-3297 3308 3342 3344 3347 3354-3355 3359 3362 3374 3388-3407 3409 3411-3412 3414-3419 3422-3424 3426-3427 3429 3440 3479 3486 3491 3494 3506 3520-3544 3546-3551 3553-3556 3558-3559 3561 3572 3606 3619 3625 3638 3652-3671 3673-3684 3686-3690 3692-3693 3704 3742 3770 3784-3807 3809-3825 3836 3851-3853 3860 3862 3865 3868 3870 3874-3875 3879 3882 3887 3889 3902 3916 3920-3925 3927 3929-3930 3932-3933 3935 3937-3939 3942-3944 3946-3947 3949-3952 3954 3956-3957 3968 4005 4019 4034 4048-4070 4072-4084 4086-4089 4100 4119 4140 4147 4154 4166 4180-4184 4186-4205 4207-4212 4214-4219 4221}}
  {input 445 target_fill_data_f2 {17}}
  {input 700 target_fill_data_f2 {0-3}}
  {input 705 target_fill_data_f2 {4}}
  {input 1130 target_fill_data_f2 {5-16}}
}
dict set part_port_budgets sfl_mshr_read_queue {
  {input 1170 axi_mshr_read_req_ready {}}
  {output 815 mshr_axi_read_req {9 17 20 25 30 43 47}}
  {output 820 mshr_axi_read_req {42 44-46}}
  {output 825 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-41}}
  {output 1095 mshr_axi_read_req_valid {}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {71}}
  {input 955 pipe_mshr_cmd_p3 {40-41 72}}
  {input 960 pipe_mshr_cmd_p3 {31 35 37 39 42-44 47 49 53 65 67-69}}
  {input 965 pipe_mshr_cmd_p3 {33 36 38 45-46 48 50-52 54-64 66 70}}
  {input 970 pipe_mshr_cmd_p3 {32 34}}
  {input 985 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28-29}}
  {input 1020 pipe_mshr_cmd_p3 {24-27}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {77}}
  {input 1270 pipe_mshr_cmd_p3 {73 78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1295 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
}
dict set part_port_budgets sfl_mshr_table {
  {input 560 axi_table_accept {0-6}}
  {input 1155 fill_table_claim_f0 {3}}
  {input 1160 fill_table_claim_f0 {0-1}}
  {input 1190 fill_table_claim_f0 {2}}
  {input 1195 fill_table_claim_f0 {4}}
  {input 1215 fill_table_claim_f0 {5}}
  {input 1570 fill_table_claim_f0 {6}}
  {input 925 fill_table_release_f5 {6}}
  {input 965 fill_table_release_f5 {3-4}}
  {input 970 fill_table_release_f5 {0-1 5}}
  {input 975 fill_table_release_f5 {2}}
  {input 915 fill_table_write_f3 {0-1 3}}
  {input 940 fill_table_write_f3 {2}}
  {input 945 fill_table_write_f3 {4-5}}
  {input 1405 fill_table_write_f3 {6}}
  {output 1030 mshr_any_free {}}
  {output 1555 mshr_pipe_free_count {0}}
  {output 1565 mshr_pipe_free_count {2-3}}
  {output 1585 mshr_pipe_free_count {1 5}}
  {output 1590 mshr_pipe_free_count {4}}
  {output 1595 mshr_pipe_free_count {6}}
  {output 1090 mshr_pipe_free_index {2}}
  {output 1100 mshr_pipe_free_index {1}}
  {output 1120 mshr_pipe_free_index {0}}
  {output 1205 mshr_pipe_free_index {3}}
  {output 1210 mshr_pipe_free_index {5}}
  {output 1235 mshr_pipe_free_index {4}}
  {output 1475 mshr_pipe_join_ok_p3 {}}
  {output 405 mshr_pipe_lookup_p1 {22}}
  {output 430 mshr_pipe_lookup_p1 {1-6 8-9 11-12 14}}
  {output 435 mshr_pipe_lookup_p1 {0 13 15}}
  {output 440 mshr_pipe_lookup_p1 {7 10}}
  {output 445 mshr_pipe_lookup_p1 {20}}
  {output 475 mshr_pipe_lookup_p1 {21}}
  {output 500 mshr_pipe_lookup_p1 {19}}
  {output 575 mshr_pipe_lookup_p1 {18}}
  {output 600 mshr_pipe_lookup_p1 {17}}
  {output 635 mshr_pipe_lookup_p1 {16}}
  {input 720 pipe_mshr_check_p2 {45}}
  {input 740 pipe_mshr_check_p2 {43}}
  {input 765 pipe_mshr_check_p2 {48}}
  {input 810 pipe_mshr_check_p2 {44}}
  {input 815 pipe_mshr_check_p2 {46}}
  {input 865 pipe_mshr_check_p2 {47}}
  {input 910 pipe_mshr_check_p2 {27}}
  {input 920 pipe_mshr_check_p2 {17 40}}
  {input 925 pipe_mshr_check_p2 {3 5 7 14 20 38}}
  {input 930 pipe_mshr_check_p2 {8 19 21 29 31 37 39}}
  {input 935 pipe_mshr_check_p2 {9}}
  {input 940 pipe_mshr_check_p2 {23 35}}
  {input 945 pipe_mshr_check_p2 {25-26}}
  {input 950 pipe_mshr_check_p2 {6 22 41}}
  {input 960 pipe_mshr_check_p2 {2 10-13 15-16 18 28 30 32-34 36 42}}
  {input 975 pipe_mshr_check_p2 {0}}
  {input 980 pipe_mshr_check_p2 {4}}
  {input 985 pipe_mshr_check_p2 {1 24}}
  {input 1065 pipe_mshr_check_p2 {50}}
  {input 1405 pipe_mshr_check_p2 {49}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {71}}
  {input 955 pipe_mshr_cmd_p3 {40-41 72}}
  {input 960 pipe_mshr_cmd_p3 {31 35 37 39 42-44 47 49 53 65 67-69}}
  {input 965 pipe_mshr_cmd_p3 {33 36 38 45-46 48 50-52 54-64 66 70}}
  {input 970 pipe_mshr_cmd_p3 {32 34}}
  {input 985 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28-29}}
  {input 1020 pipe_mshr_cmd_p3 {24-27}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {77}}
  {input 1270 pipe_mshr_cmd_p3 {73 78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1295 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 415 pipe_mshr_lookup_p1 {4}}
  {input 425 pipe_mshr_lookup_p1 {0-1 3 5 7}}
  {input 430 pipe_mshr_lookup_p1 {51}}
  {input 435 pipe_mshr_lookup_p1 {50 52-53}}
  {input 440 pipe_mshr_lookup_p1 {2 6}}
  {input 465 pipe_mshr_lookup_p1 {54}}
  {input 470 pipe_mshr_lookup_p1 {9}}
  {input 475 pipe_mshr_lookup_p1 {8}}
  {input 505 pipe_mshr_lookup_p1 {15 17 19-20 23 25-26 30 42-43 46 48}}
  {input 510 pipe_mshr_lookup_p1 {11-13 21 24 28-29 45 47}}
  {input 515 pipe_mshr_lookup_p1 {10 18 22 27 31-32 36 39 44 49}}
  {input 520 pipe_mshr_lookup_p1 {16 38}}
  {input 525 pipe_mshr_lookup_p1 {14 34 37 41}}
  {input 530 pipe_mshr_lookup_p1 {33 35 40}}
  {input 660 pipe_mshr_lookup_p1 {55}}
  {output 920 table_fill_entries {8 27 41 53-54 59 61 63 74 88-92 94-95 98-106 108-118 121-124 126 128 140 155 158-159 164 168 172-173 179-180 182-183 185-186 188-189 191 193 195 206 220 222-223 226-227 231-233 235-237 240-244 247 250 253 256 258 260 272 291 293 297-298 303 307 309 316 318 320-321 323 326 338 352-356 358 360-362 365-368 370-372 374 376-381 383 385-388 390-391 393 404 423 425 429 446-448 450 455 458 470 484-488 490 492-494 496-511 515 517-520 522-523 525 536 555 558-559 565 568 582 585 587 590 602 616-647 649-657 668 684 687 689-691 697 700-701 704 714 717 719 722 734 748-749 751-754 756-766 768-769 771-773 775-779 781-789 800 819 829 832 846 849 851 854 866 880-911 913-921 932 951 961 964 968 972 974 978 981 983 986 998 1012-1033 1035-1039 1041-1043 1045-1053 1064 1130 1144-1185 1196 1212 1215 1222 1233-1234 1239-1240 1244 1246-1248 1251 1262 1276-1277 1279-1280 1282-1287 1289-1299 1301-1304 1307-1309 1311 1315-1316 1328 1365 1371 1378-1379 1383 1394 1408-1430 1432-1436 1438-1443 1446-1448 1460 1476 1494 1498 1508 1513 1526 1540-1541 1543-1559 1561-1563 1565-1573 1575-1578 1580-1581 1592 1630 1658 1672-1695 1697-1713 1724 1739 1743 1745-1746 1748 1750 1753 1756 1758 1762 1771-1772 1775 1790 1804 1806-1808 1810 1813 1815 1817-1818 1820-1821 1823 1825-1827 1829-1836 1839-1840 1842-1845 1856 1875 1907 1922 1936-1940 1942-1972 1974-1977 1988 2035-2036 2054 2068-2100 2103-2109 2120 2139 2142-2143 2153 2162 2164-2166 2171 2186 2200-2204 2206-2218 2220-2227 2229 2233-2236 2238-2241 2252 2271 2274-2275 2284-2285 2292 2294 2296-2298 2300-2301 2303 2318 2332-2336 2338-2349 2352-2359 2361 2365 2368 2370-2373 2384 2403 2405 2408-2409 2424 2426 2428 2430 2433 2435 2437 2439 2450 2464-2468 2470 2472-2473 2476-2489 2491 2493 2495 2497-2500 2502 2504 2516 2535 2537-2539 2541 2558 2560 2562 2567 2569-2571 2582 2596-2600 2602 2606 2608-2623 2625 2627 2629-2632 2634 2648 2667 2670-2671 2677 2680 2688 2694 2697 2699 2702 2714 2728-2759 2761-2769 2780 2799 2802-2803 2807 2809 2812 2820 2826 2829 2831 2834 2846 2860-2872 2874-2891 2893-2901 2912 2931 2941 2944 2958 2961 2963 2966 2978 2992-3023 3025-3033 3044 3063 3073 3076 3090 3093 3095 3098 3110 3124-3155 3157-3165 3176 3242 3256-3297 3308 3342 3344 3347 3354-3355 3359 3362 3374 3388-3407 3409 3411-3412 3414-3419 3422-3424 3426-3427 3429 3440 3479 3486 3491 3494 3506 3520-3544 3546-3551 3553-3556 3558-3559 3561 3572 3606 3619 3625 3638 3652-3671 3673-3684 3686-3690 3692-3693 3704 3742 3770 3784-3807 3809-3825 3836 3851-3853 3860 3862 3865 3868 3870 3874-3875 3879 3882 3887 3889 3902 3916 3920-3925 3927 3929-3930 3932-3933 3935 3937-3939 3942-3944 3946-3947 3949-3952 3954 3956-3957 3968 4005 4019 4034 4048-4070 4072-4084 4086-4089 4100 4119 4140 4147 4154 4166 4180-4184 4186-4205 4207-4212 4214-4219 4221}}
  {output 925 table_fill_entries {22-26 28-40 42-52 55-58 60 62 93 96-97 107 119-120 125 127 129 154 156-157 160-163 165-167 169-171 174-178 181 184 187 190 192 194 221 224-225 228-230 234 238-239 245-246 248-249 251-252 254-255 257 259 261 286-290 292 294-296 299-302 304-306 308 310-315 317 319 322 324-325 327 357 359 363-364 369 373 375 382 384 389 392 418-422 424 426-428 430-445 449 451-454 456-457 459 489 491 495 512-514 516 521 524 550-554 556-557 560-564 566-567 569-581 583-584 586 588-589 591 648 682-683 685-686 688 692-696 698-699 702-703 705-713 715-716 718 720-721 723 750 755 767 770 774 780 814-818 820-828 830-831 833-845 847-848 850 852-853 855 912 946-950 952-960 962-963 965-967 969-971 973 975-977 979-980 982 984-985 987 1034 1040 1044 1078-1119 1210-1211 1213-1214 1216-1221 1223-1232 1235-1238 1241-1243 1245 1249-1250 1278 1281 1288 1300 1305-1306 1310 1312-1314 1317 1342-1364 1366-1370 1372-1377 1380-1382 1431 1437 1444-1445 1449 1474-1475 1477-1493 1495-1497 1499-1507 1509-1512 1514-1515 1542 1560 1564 1574 1579 1606-1629 1631-1647 1696 1738 1740-1742 1744 1747 1749 1751-1752 1754-1755 1757 1759-1761 1763-1770 1773-1774 1776-1779 1805 1809 1811-1812 1814 1816 1819 1822 1824 1828 1837-1838 1841 1870-1874 1876-1906 1908-1911 1941 1973 2002-2034 2037-2043 2101-2102 2134-2138 2140-2141 2144-2152 2154-2161 2163 2167-2170 2172-2175 2205 2219 2228 2230-2232 2237 2266-2270 2272-2273 2276-2283 2286-2291 2293 2295 2299 2302 2304-2307 2337 2350-2351 2360 2362-2364 2366-2367 2369 2398-2402 2404 2406-2407 2410-2423 2425 2427 2429 2431-2432 2434 2436 2438 2469 2471 2474-2475 2490 2492 2494 2496 2501 2503 2505 2530-2534 2536 2540 2542-2557 2559 2561 2563-2566 2568 2601 2603-2605 2607 2624 2626 2628 2633 2635-2637 2662-2666 2668-2669 2672-2676 2678-2679 2681-2687 2689-2693 2695-2696 2698 2700-2701 2703 2760 2794-2798 2800-2801 2804-2806 2808 2810-2811 2813-2819 2821-2825 2827-2828 2830 2832-2833 2835 2873 2892 2926-2930 2932-2940 2942-2943 2945-2957 2959-2960 2962 2964-2965 2967 3024 3058-3062 3064-3072 3074-3075 3077-3089 3091-3092 3094 3096-3097 3099 3156 3190-3231 3322-3341 3343 3345-3346 3348-3353 3356-3358 3360-3361 3363 3408 3410 3413 3420-3421 3425 3428 3454-3478 3480-3485 3487-3490 3492-3493 3495 3545 3552 3557 3560 3586-3605 3607-3618 3620-3624 3626-3627 3672 3685 3691 3718-3741 3743-3759 3808 3850 3854-3859 3861 3863-3864 3866-3867 3869 3871-3873 3876-3878 3880-3881 3883-3886 3888 3890-3891 3917-3919 3926 3928 3931 3934 3936 3940-3941 3945 3948 3953 3955 3982-4004 4006-4018 4020-4023 4071 4085 4114-4118 4120-4139 4141-4146 4148-4153 4155 4185 4206 4213 4220}}
  {output 1035 table_fill_entries {276 1198-1199 2122 2518 2782 3838}}
  {output 1040 table_fill_entries {277 474-475 803 2387 2850-2851 2915 2982-2983 3247 3312 3378-3379 3574-3575 4171}}
  {output 1045 table_fill_entries {343 408-409 605 802 804-805 936-937 1066-1067 1330-1331 1594-1595 1726-1727 1858-1859 1861 1926-1927 1990-1991 2058 2123 2190 2254-2255 2322-2323 2386 2389 2454 2519 2650-2651 2783 2914 2916-2917 3046-3047 3180-3181 3246 3313 3642 3774 3839 3904-3905 3972-3973 4038}}
  {output 1050 table_fill_entries {78-79 208-209 211 604 606 673 1002-1003 1135 1266-1267 1462-1464 1530-1531 1662-1663 1795 2191 2455 3048 3114-3115 3311 3442-3444 3576 3643 3706 3970-3971 4039 4170}}
  {output 1055 table_fill_entries {4 10-13 76-77 136-137 142-145 210 268-269 274-275 342 400-401 406-407 532-533 538-541 664 670-672 738 796-797 870 928-929 934-935 1060-1061 1068-1069 1192-1193 1200-1201 1324-1325 1332-1333 1397-1399 1456-1457 1465 1588-1589 1596-1597 1720-1721 1728-1729 1852-1853 1860 1924 1984-1985 1992-1993 2116-2117 2124-2125 2188 2248 2256-2257 2380-2381 2388 2452-2453 2512-2513 2520-2521 2584-2585 2644 2652-2653 2718 2776 2784-2785 2908-2909 2980-2981 3040 3049 3172-3173 3178-3179 3244-3245 3304-3305 3310 3376-3377 3436-3437 3445 3508-3510 3568-3569 3577 3640-3641 3700-3701 3707-3709 3772-3773 3832 3840-3841 3964-3965 4036-4037 4096-4097 4102-4105 4168-4169}}
  {output 1060 table_fill_entries {5 14-20 70-71 75 138 141 202-203 270 278-284 334-335 339-341 402 410-416 466-467 472-473 534 598-599 603 607 665-666 730-731 735-737 739 798 801 806-812 862-863 867-869 871 930 994-995 999-1001 1062 1070-1076 1126-1127 1131-1134 1194 1202-1208 1258-1259 1263-1265 1326 1334-1340 1390-1391 1395-1396 1458 1466-1472 1522-1523 1527-1529 1590 1598-1604 1654-1655 1659-1661 1722 1786-1787 1792-1794 1854 1862-1868 1918-1919 1923 1925 1986 1994-2000 2050-2051 2055-2057 2059 2118 2126-2132 2182-2183 2187 2189 2249-2250 2253 2258-2264 2314-2315 2320-2321 2382 2385 2390-2396 2446-2447 2451 2514 2522-2528 2578-2579 2583 2586-2587 2645-2646 2654-2660 2710-2711 2715-2717 2719 2777-2778 2786-2792 2842-2843 2848-2849 2910 2918-2924 2974-2975 2979 3041-3042 3050-3056 3106-3107 3111-3113 3174 3182-3188 3238-3239 3243 3306 3314-3320 3370-3371 3375 3438 3446-3452 3502-3504 3511 3570 3573 3578-3584 3634-3635 3639 3702 3710-3716 3766-3767 3771 3775 3833-3834 3842-3848 3898-3899 3903 3906-3907 3966 3974-3980 4030-4031 4098 4106-4112 4162-4163 4167}}
  {output 1065 table_fill_entries {6-7 9 21 72 80-87 139 146-153 204 207 212-219 271 273 285 336 344-351 403 405 417 468 471 476-483 535 537 542-549 600 608-615 667 669 674-681 732 740-746 799 813 864 872-879 931 933 938-945 996 1004-1011 1063 1065 1077 1128 1136-1143 1195 1197 1209 1260 1268-1275 1327 1329 1341 1392-1393 1400-1407 1459 1461 1473 1524 1532-1539 1591 1593 1605 1656 1664-1671 1723 1725 1730-1737 1788 1791 1796-1803 1855 1857 1869 1920 1928-1935 1987 1989 2001 2052 2060-2067 2119 2121 2133 2184 2192-2199 2251 2265 2316 2324-2330 2383 2397 2448 2456-2463 2515 2517 2529 2580 2588-2595 2647 2649 2661 2712 2720-2726 2779 2781 2793 2844 2847 2852-2858 2911 2913 2925 2976 2984-2991 3043 3045 3057 3108 3116-3122 3175 3177 3189 3240 3248-3255 3307 3309 3321 3372 3380-3387 3439 3441 3453 3507 3512-3519 3571 3585 3636 3644-3651 3703 3705 3717 3768 3776-3783 3835 3837 3849 3900 3908-3914 3967 3969 3981 4032 4035 4040-4047 4099 4101 4113 4164 4172-4179}}
  {output 1070 table_fill_entries {73 205 337 469 601 733 747 865 997 1129 1261 1525 1657 1789 1921 2053 2185 2317 2319 2331 2449 2581 2713 2727 2845 2859 2977 3109 3123 3241 3373 3505 3637 3769 3901 3915 4033 4165}}
  {output 1335 table_fill_entries {2046}}
  {output 1340 table_fill_entries {66 1122}}
  {output 1345 table_fill_entries {726 858 1650 1914}}
  {output 1350 table_fill_entries {0 198 330 462 1584 1716 1980}}
  {output 1355 table_fill_entries {1056 1254 1386 1518}}
  {output 1360 table_fill_entries {528 594 660 792 924 1848}}
  {output 1365 table_fill_entries {132 264 396 529 595 661 727 793 859 990-991 1188 1782}}
  {output 1370 table_fill_entries {925 1320 1452 2112 2178 2244 2310 2376 2442 2508 2574 2640 2706 2772 2838 2904 2970 3036 3102 3168 3300 3432 3498 3564 3630 3696 3828 3960 4092}}
  {output 1375 table_fill_entries {1189 1453 1519 1585 1717 1849 1981 3234 3366 3762 3894 4026 4093 4158}}
  {output 1380 table_fill_entries {133 199 397 463 1255 1651 1783 1915 2047 3697 3895 4027 4159}}
  {output 1385 table_fill_entries {2113 2179 2245 2311 2377 2443 2509 2575 2641 2707 2773 2839 2905 2971 3037 3103 3169 3235 3301 3367 3433 3499 3565 3631 3763 3829 3961}}
  {output 1390 table_fill_entries {1 135 265 267 399 795 927 1057 1123 1191 1321 1323 1387 1455 1851 1983 2379 2511 3039 3496 3562 3567 3963}}
  {output 1395 table_fill_entries {3 67 69 134 201 266 331 333 398 465 530-531 597 662-663 729 794 861 926 1059 1125 1257 1322 1389 1454 1521 1587 1653 1719 1785 1850 1917 1982 2114-2115 2181 2246-2247 2374 2378 2440 2445 2506 2510 2577 2642-2643 2709 2774-2775 2841 2902 2907 2968 2973 3038 3170-3171 3303 3364 3369 3430 3435 3497 3501 3563 3566 3628 3694 3699 3765 3830-3831 3892 3958 3962 4024 4090 4095 4161}}
  {output 1400 table_fill_entries {68 200 262 328 332 464 596 728 790 860 922 993 1124 1190 1256 1384 1388 1450 1520 1586 1652 1718 1784 1916 2049 2180 2308 2313 2444 2507 2576 2708 2836 2840 2903 2906 2972 3034 3105 3237 3368 3431 3500 3633 3764 3897 3959 4029 4160}}
  {output 1405 table_fill_entries {2 196 394 724 856 923 1058 1318 1451 2309 2312 2375 2441 2837 2969 3035 3104 3302 3365 3434 3629 3632 3695 3698 3893 4025 4028 4091 4094 4156 4222}}
  {output 1410 table_fill_entries {197 263 329 395 725 791 857 992 1252 1385 1516 1582 1780 2048 2242 2572 2638 2704 2770 3100 3166 3236 3298 3760 3826 3896 4223}}
  {output 1415 table_fill_entries {130 460 592 658 988 1054 1253 1319 1583 1846 1912 1978 2177 2243 2573 2639 2771 3101 3167 3232-3233 3299 3827 4157}}
  {output 1420 table_fill_entries {64-65 131 526 659 989 1055 1120 1186 1517 1781 1913 1979 2176 2705 3761}}
  {output 1425 table_fill_entries {461 593 1121 1187 1648 1714 1847 2044 2110}}
  {output 1430 table_fill_entries {527 1649 1715 2111}}
  {output 1435 table_fill_entries {2045}}
  {output 1000 table_target_slots {173 176 182}}
  {output 1005 table_target_slots {98 107 113 116 119 131 137 140 161 164 170 179 185 188 191}}
  {output 1010 table_target_slots {48-49 51-52 54-55 57-58 60 63-64 66-67 69 72-73 75 78-79 81-82 84-85 87 90 101 104 110 122 125 128 143 146 155 158 167}}
  {output 1015 table_target_slots {61 70 76 88 91 93-94 134 149 152}}
  {output 1020 table_target_slots {144-145 150-151 153 156-157 159 162-163 174 180}}
  {output 1025 table_target_slots {2 8 11 14 20 26 29 32 35 38 41 44 62 68 74 80 86 92 147-148 154 160 165-166 168-169 171-172 175 177-178 181 183-184 186-187 189-190}}
  {output 1030 table_target_slots {5 17 23 47 50 53 56 59 65 71 77 83 89 95}}
  {output 1035 table_target_slots {6 18 24 30 36-37 42 96 102 108 114 138}}
  {output 1040 table_target_slots {0-1 3 7 9-10 12-13 15 19 21-22 25 27-28 31 33-34 39-40 43 45-46 97 99 103 109 111 115 117 120-121 126-127 129 132-133 135 139}}
  {output 1045 table_target_slots {4 16 100 105-106 112 118 123-124 130 136 141-142}}
}
dict set part_port_budgets sfl_mshr_targets {
  {input 985 fill_target_read_addr_f1 {7}}
  {input 990 fill_target_read_addr_f1 {8}}
  {input 1005 fill_target_read_addr_f1 {3-6}}
  {input 1020 fill_target_read_addr_f1 {2}}
  {input 1025 fill_target_read_addr_f1 {1}}
  {input 1040 fill_target_read_addr_f1 {0}}
  {input 1570 fill_target_read_en_f1 {}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {71}}
  {input 955 pipe_mshr_cmd_p3 {40-41 72}}
  {input 960 pipe_mshr_cmd_p3 {31 35 37 39 42-44 47 49 53 65 67-69}}
  {input 965 pipe_mshr_cmd_p3 {33 36 38 45-46 48 50-52 54-64 66 70}}
  {input 970 pipe_mshr_cmd_p3 {32 34}}
  {input 985 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28-29}}
  {input 1020 pipe_mshr_cmd_p3 {24-27}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {77}}
  {input 1270 pipe_mshr_cmd_p3 {73 78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1295 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 935 table_target_slots {4 16 124 130 136}}
  {input 940 table_target_slots {0-1 3 7 9-10 13 15 19 21-22 27-28 33-34 39-40 45-46 97 99-100 103 105-106 109 111-112 115 117-118 120-121 123 126-127 129 132-133 135 139 141-142}}
  {input 945 table_target_slots {6 12 18 24-25 30-31 36-37 42-43 96 102 108 114 138}}
  {input 950 table_target_slots {5 17 50 53 59 65 71 77 89 95}}
  {input 955 table_target_slots {2 8 11 14 20 23 29 32 35 41 47 56 62 68 74 80 83 86 92 147-148 154 160 165-166 171-172 177-178 181 183-184 189-190}}
  {input 960 table_target_slots {26 38 44 144-145 150-151 153 156-157 159 162-163 168-169 174-175 180 186-187}}
  {input 965 table_target_slots {88 93-94 134 152}}
  {input 970 table_target_slots {48-49 52 55 57-58 60-61 63-64 66-67 69-70 72-73 75-76 78-79 81-82 84-85 87 90-91 101 104 110 125 128 143 149 158 167}}
  {input 975 table_target_slots {51 54 98 107 113 119 122 131 137 140 146 155 161 164 185 188 191}}
  {input 980 table_target_slots {116 170 173 176 179 182}}
  {output 850 target_fill_data_f2 {5-16}}
  {output 1275 target_fill_data_f2 {4}}
  {output 1280 target_fill_data_f2 {0-3}}
  {output 1535 target_fill_data_f2 {17}}
}
# END GENERATED PART BUDGETS sfl_mshr
# BEGIN GENERATED PART BUDGETS sfl_ingress
# Written by syn/port_budget.py --parent sfl_ingress from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_ingress_issue {
  {output 315 ingress_maint_op_taken {}}
  {output 705 ingress_pipe_op_p0 {64}}
  {output 735 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
  {output 750 ingress_pipe_op_p0 {69-71 78-81}}
  {output 765 ingress_pipe_op_p0 {110-137}}
  {output 790 ingress_pipe_op_p0 {138}}
  {output 850 ingress_pipe_op_p0 {94-100 102-108}}
  {output 860 ingress_pipe_op_p0 {140 142}}
  {output 870 ingress_pipe_op_p0 {101 109}}
  {output 875 ingress_pipe_op_p0 {143}}
  {output 885 ingress_pipe_op_p0 {54-55}}
  {output 890 ingress_pipe_op_p0 {141}}
  {output 895 ingress_pipe_op_p0 {144}}
  {output 910 ingress_pipe_op_p0 {3}}
  {output 915 ingress_pipe_op_p0 {28-51 53 139}}
  {output 920 ingress_pipe_op_p0 {52}}
  {output 930 ingress_pipe_op_p0 {0-2}}
  {output 950 ingress_pipe_op_p0 {8-10}}
  {output 965 ingress_pipe_op_p0 {4-7}}
  {output 975 ingress_pipe_op_p0 {11}}
  {output 1005 ingress_pipe_op_p0 {12-18}}
  {output 1010 ingress_pipe_op_p0 {20-26}}
  {output 1030 ingress_pipe_op_p0 {19 27}}
  {output 1040 ingress_pipe_op_p0 {57}}
  {output 1045 ingress_pipe_op_p0 {56}}
  {output 1070 ingress_pipe_op_p0 {58}}
  {output 1310 ingress_pipe_op_p0 {146}}
  {output 1325 ingress_pipe_op_p0 {145}}
  {input 945 ingress_table_accept {}}
  {output 510 issue_table_pick {0 2 12-13}}
  {output 515 issue_table_pick {8 25}}
  {output 530 issue_table_pick {10 18 27 30}}
  {output 535 issue_table_pick {3 20}}
  {output 545 issue_table_pick {1 26}}
  {output 550 issue_table_pick {15 31}}
  {output 555 issue_table_pick {14 21}}
  {output 565 issue_table_pick {5-7}}
  {output 570 issue_table_pick {4 11}}
  {output 575 issue_table_pick {16}}
  {output 580 issue_table_pick {9 22-24 29}}
  {output 585 issue_table_pick {17 28}}
  {output 595 issue_table_pick {19}}
  {output 1600 issue_table_read_entry {4}}
  {output 1635 issue_table_read_entry {3}}
  {output 1640 issue_table_read_entry {2}}
  {output 1660 issue_table_read_entry {1}}
  {output 1675 issue_table_read_entry {0}}
  {input 1390 lock_issue_maint_first {}}
  {input 980 lock_issue_maint_ready {}}
  {input 605 maint_ingress_op {58}}
  {input 655 maint_ingress_op {19 27}}
  {input 660 maint_ingress_op {18 20-21 26 57}}
  {input 665 maint_ingress_op {24}}
  {input 670 maint_ingress_op {56}}
  {input 675 maint_ingress_op {12-13}}
  {input 680 maint_ingress_op {16 22 25}}
  {input 685 maint_ingress_op {23}}
  {input 690 maint_ingress_op {4 11}}
  {input 695 maint_ingress_op {5 8 10 14}}
  {input 700 maint_ingress_op {17}}
  {input 705 maint_ingress_op {15}}
  {input 710 maint_ingress_op {6}}
  {input 715 maint_ingress_op {9}}
  {input 720 maint_ingress_op {7}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 880 pipe_ingress_hold {}}
  {input 995 pipe_stall {}}
  {input 935 table_ingress_accept_index {4}}
  {input 945 table_ingress_accept_index {3}}
  {input 960 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {0}}
  {input 1025 table_ingress_accept_index {1}}
  {input 945 table_issue_free {4}}
  {input 955 table_issue_free {14}}
  {input 960 table_issue_free {17}}
  {input 980 table_issue_free {3}}
  {input 985 table_issue_free {5 7 19}}
  {input 990 table_issue_free {23}}
  {input 995 table_issue_free {9}}
  {input 1005 table_issue_free {16 22}}
  {input 1010 table_issue_free {20 24 26}}
  {input 1015 table_issue_free {8 10 21}}
  {input 1020 table_issue_free {18}}
  {input 1025 table_issue_free {1}}
  {input 1035 table_issue_free {28}}
  {input 1040 table_issue_free {6 15}}
  {input 1045 table_issue_free {30-31}}
  {input 1050 table_issue_free {29}}
  {input 1070 table_issue_free {12}}
  {input 1075 table_issue_free {27}}
  {input 1080 table_issue_free {0 2}}
  {input 1085 table_issue_free {13 25}}
  {input 1105 table_issue_free {11}}
  {input 905 table_issue_read_req {42 50}}
  {input 915 table_issue_read_req {35-36}}
  {input 920 table_issue_read_req {37-41 43-49}}
  {input 960 table_issue_read_req {79}}
  {input 975 table_issue_read_req {51-78}}
  {input 985 table_issue_read_req {10-12 19-22}}
  {input 995 table_issue_read_req {0-4 6-9 13-18 23-34}}
  {input 1015 table_issue_read_req {5}}
  {input 780 table_issue_ready {31}}
  {input 800 table_issue_ready {30}}
  {input 805 table_issue_ready {0}}
  {input 810 table_issue_ready {1 11}}
  {input 815 table_issue_ready {2-3 7-8 10 15-21 24-25 27-29}}
  {input 820 table_issue_ready {4-6 9 12-14 22-23 26}}
  {input 855 table_issue_valid {14 16-17 21-22 27}}
  {input 860 table_issue_valid {5 7 9-10 18}}
  {input 865 table_issue_valid {1 3 8 13 23-24}}
  {input 870 table_issue_valid {2 12 15 19 26 28-30}}
  {input 875 table_issue_valid {11 25}}
  {input 880 table_issue_valid {20 31}}
  {input 885 table_issue_valid {0}}
  {input 890 table_issue_valid {4}}
  {input 895 table_issue_valid {6}}
}
dict set part_port_budgets sfl_ingress_mesh {
  {output 920 ingress_err_event {88}}
  {output 940 ingress_err_event {86}}
  {output 955 ingress_err_event {43-84}}
  {output 960 ingress_err_event {16-27 85}}
  {output 965 ingress_err_event {32-39 87}}
  {output 990 ingress_err_event {89}}
  {output 1020 ingress_err_event {0-15 28-31 40-42}}
  {output 905 ingress_req_err_event {88}}
  {output 925 ingress_req_err_event {86}}
  {output 960 ingress_req_err_event {8-10 16-27 43-84}}
  {output 1005 ingress_req_err_event {89}}
  {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
  {input 845 maint_ingress_init_done {}}
  {output 820 mesh_lock_accept_set {0}}
  {output 840 mesh_lock_accept_set {3 5 7}}
  {output 850 mesh_lock_accept_set {4}}
  {output 855 mesh_lock_accept_set {2 6}}
  {output 860 mesh_lock_accept_set {1}}
  {input 560 mesh_req_addr {0-41}}
  {input 560 mesh_req_opcode {0-2}}
  {input 560 mesh_req_partition {0-3}}
  {input 560 mesh_req_prefetch {}}
  {input 560 mesh_req_signature {0-11}}
  {input 560 mesh_req_txn_id {0-11}}
  {input 560 mesh_req_valid {}}
  {output 1035 mesh_table_accept {}}
  {output 755 mesh_table_accept_data {}}
  {output 820 mesh_table_pair {}}
  {output 850 mesh_table_pair_entry {2}}
  {output 855 mesh_table_pair_entry {0}}
  {output 880 mesh_table_pair_entry {3-4}}
  {output 890 mesh_table_pair_entry {1}}
  {output 515 mesh_table_req {0-2 4}}
  {output 525 mesh_table_req {3}}
  {output 735 mesh_table_req {18}}
  {output 760 mesh_table_req {77-79}}
  {output 765 mesh_table_req {6-17 19-34}}
  {output 910 mesh_table_req {5}}
  {output 1040 mesh_table_req {59}}
  {output 1045 mesh_table_req {51 73-74}}
  {output 1050 mesh_table_req {52 57 61 67-68 70 72}}
  {output 1055 mesh_table_req {39 42 53 55 65 71 76}}
  {output 1060 mesh_table_req {36 47 50 54 56 60 62-63 66 69 75}}
  {output 1065 mesh_table_req {58}}
  {output 1070 mesh_table_req {35 37-38 41 43-46 64}}
  {output 1075 mesh_table_req {40}}
  {output 1080 mesh_table_req {48-49}}
  {input 560 mesh_wdata_byte_en {0-63}}
  {input 560 mesh_wdata_data {0-511}}
  {input 560 mesh_wdata_poison {0-7}}
  {input 560 mesh_wdata_txn_id {0-11}}
  {input 560 mesh_wdata_valid {}}
  {output 695 mesh_wdb_store {}}
  {output 590 mesh_wdb_store_data {11-70}}
  {output 625 mesh_wdb_store_data {8-10 71}}
  {output 725 mesh_wdb_store_data {0-7 72-583}}
  {output 560 slice_req_credit {}}
  {output 560 slice_wdata_credit {}}
  {input 975 table_credit_free {}}
  {input 935 table_ingress_accept_index {4}}
  {input 945 table_ingress_accept_index {3}}
  {input 960 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {0}}
  {input 1025 table_ingress_accept_index {1}}
  {input 665 table_ingress_space {}}
  {input 1275 wdb_credit_free_count {1}}
  {input 1455 wdb_credit_free_count {0}}
  {input 710 wdb_ingress_space {}}
  {input 830 wdb_ingress_store_index {1-2}}
  {input 835 wdb_ingress_store_index {3-4}}
  {input 875 wdb_ingress_store_index {0}}
}
dict set part_port_budgets sfl_maint_lock {
  {input 1120 ingress_lock_accept_set {1}}
  {input 1125 ingress_lock_accept_set {2 6}}
  {input 1135 ingress_lock_accept_set {4}}
  {input 1140 ingress_lock_accept_set {3 5 7}}
  {input 1165 ingress_lock_accept_set {0}}
  {input 945 ingress_table_accept {}}
  {input 560 issue_lock_maint_pick {}}
  {input 1385 issue_lock_pick {19}}
  {input 1395 issue_lock_pick {17 28}}
  {input 1400 issue_lock_pick {9 22-24 29}}
  {input 1405 issue_lock_pick {16}}
  {input 1410 issue_lock_pick {4}}
  {input 1415 issue_lock_pick {5-7 11}}
  {input 1425 issue_lock_pick {14 21}}
  {input 1430 issue_lock_pick {15 31}}
  {input 1435 issue_lock_pick {1 26}}
  {input 1445 issue_lock_pick {3 20}}
  {input 1450 issue_lock_pick {10 30}}
  {input 1455 issue_lock_pick {18 27}}
  {input 1465 issue_lock_pick {8}}
  {input 1470 issue_lock_pick {0 2 12-13 25}}
  {output 590 lock_issue_maint_first {}}
  {output 1000 lock_issue_maint_ready {}}
  {output 1505 lock_table_block {4-6 9 12-14 21-23 26 29}}
  {output 1510 lock_table_block {2-3 7-8 10 15-20 24-25 27-28}}
  {output 1520 lock_table_block {0 11}}
  {output 1525 lock_table_block {1}}
  {output 1535 lock_table_block {30}}
  {output 1560 lock_table_block {31}}
  {input 605 maint_ingress_op {58}}
  {input 655 maint_ingress_op {19 27}}
  {input 660 maint_ingress_op {18 20-21 26 57}}
  {input 665 maint_ingress_op {24}}
  {input 670 maint_ingress_op {56}}
  {input 675 maint_ingress_op {12-13}}
  {input 680 maint_ingress_op {16 22 25}}
  {input 685 maint_ingress_op {23}}
  {input 690 maint_ingress_op {4 11}}
  {input 695 maint_ingress_op {5 8 10 14}}
  {input 700 maint_ingress_op {17}}
  {input 705 maint_ingress_op {15}}
  {input 710 maint_ingress_op {6}}
  {input 715 maint_ingress_op {9}}
  {input 720 maint_ingress_op {7}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 745 maint_ingress_op_valid {}}
  {input 995 pipe_stall {}}
  {input 935 table_ingress_accept_index {4}}
  {input 945 table_ingress_accept_index {3}}
  {input 960 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {0}}
  {input 1025 table_ingress_accept_index {1}}
  {input 855 table_issue_valid {14 16-17 21-22 27}}
  {input 860 table_issue_valid {5 7 9-10 18}}
  {input 865 table_issue_valid {1 3 8 13 23-24}}
  {input 870 table_issue_valid {2 12 15 19 26 28-30}}
  {input 875 table_issue_valid {11 25}}
  {input 880 table_issue_valid {20 31}}
  {input 885 table_issue_valid {0}}
  {input 890 table_issue_valid {4}}
  {input 895 table_issue_valid {6}}
  {input 985 table_lock_in_flight {16}}
  {input 1005 table_lock_in_flight {0 19}}
  {input 1010 table_lock_in_flight {7 9 15}}
  {input 1015 table_lock_in_flight {11 31}}
  {input 1020 table_lock_in_flight {5 14 17 29}}
  {input 1030 table_lock_in_flight {23}}
  {input 1035 table_lock_in_flight {20-21}}
  {input 1040 table_lock_in_flight {4 28}}
  {input 1045 table_lock_in_flight {25}}
  {input 1050 table_lock_in_flight {3}}
  {input 1055 table_lock_in_flight {1 8 10 24}}
  {input 1060 table_lock_in_flight {6 26}}
  {input 1065 table_lock_in_flight {2 22}}
  {input 1075 table_lock_in_flight {30}}
  {input 1085 table_lock_in_flight {12-13}}
  {input 1090 table_lock_in_flight {27}}
  {input 1100 table_lock_in_flight {18}}
  {input 825 table_lock_set {1-2 4-5}}
  {input 830 table_lock_set {57 231}}
  {input 835 table_lock_set {63 69 95}}
  {input 840 table_lock_set {0 66 98 100-101 103 161 234 237}}
  {input 845 table_lock_set {31 58-59 68 71-72 91-93 163 167 171 184-185 187 189 224 235-236 243-246}}
  {input 850 table_lock_set {3 24 29 56 62 64 79 88 94 146-147 150 160 162 181 186 190 228-229}}
  {input 855 table_lock_set {8 25-26 67 204 218-219 221 223 225 232}}
  {input 860 table_lock_set {11 27 48 50 55 75 102 137 151 165 168 177 180 191 196 198-200 205 222 227 233 240 242}}
  {input 865 table_lock_set {9-10 12-15 19 22 30 42 44 49 52 73-74 76-77 99 107 116 120 125 128 130 133 136 166 172 194 207 217 220 249 251 254-255}}
  {input 870 table_lock_set {53-54 78 123 127 129 134 152-159 169 178-179 188 208 212 214-216}}
  {input 875 table_lock_set {16-17 20 23 41 43 104 106 108-111 141 164 202 209-211 213 253}}
  {input 880 table_lock_set {70 82-87 138 170 201}}
  {input 885 table_lock_set {7 18 32 34-36 38 40 61 80-81 112 114 140 174-175 183 203}}
  {input 890 table_lock_set {6 21 33 37 39 45 60 115 144 148-149 173 248 252}}
  {input 895 table_lock_set {65 89-90 176 182 226 230 239 241 247 250}}
  {input 900 table_lock_set {51 105 117 139 145 238}}
  {input 905 table_lock_set {97 142}}
  {input 910 table_lock_set {28 46-47 96 113 118 121-122 143}}
  {input 915 table_lock_set {119 124 131-132 193 195}}
  {input 920 table_lock_set {192 197}}
  {input 925 table_lock_set {135 206}}
  {input 935 table_lock_set {126}}
}
dict set part_port_budgets sfl_req_table {
  {input 945 ingress_table_accept {}}
  {input 1225 ingress_table_accept_data {}}
  {input 1160 ingress_table_pair {}}
  {input 1090 ingress_table_pair_entry {1}}
  {input 1100 ingress_table_pair_entry {3-4}}
  {input 1125 ingress_table_pair_entry {0}}
  {input 1130 ingress_table_pair_entry {2}}
  {input 830 ingress_table_pair_wdb {1-2}}
  {input 835 ingress_table_pair_wdb {3-4}}
  {input 875 ingress_table_pair_wdb {0}}
  {input 900 ingress_table_req {48-49}}
  {input 905 ingress_table_req {40}}
  {input 910 ingress_table_req {35 37-38 41 43-46 64}}
  {input 915 ingress_table_req {58}}
  {input 920 ingress_table_req {36 47 50 56 60 62-63 69}}
  {input 925 ingress_table_req {39 42 53-54 65-66 71 75-76}}
  {input 930 ingress_table_req {55 57 61 67-68 70 72}}
  {input 935 ingress_table_req {51-52 73-74}}
  {input 940 ingress_table_req {59}}
  {input 1070 ingress_table_req {5}}
  {input 1215 ingress_table_req {6-17 19-34}}
  {input 1220 ingress_table_req {77-79}}
  {input 1245 ingress_table_req {18}}
  {input 1455 ingress_table_req {3}}
  {input 1465 ingress_table_req {0-2 4}}
  {input 1385 issue_table_pick {19}}
  {input 1395 issue_table_pick {17 28}}
  {input 1400 issue_table_pick {9 22-24 29}}
  {input 1405 issue_table_pick {16}}
  {input 1410 issue_table_pick {4}}
  {input 1415 issue_table_pick {5-7 11}}
  {input 1425 issue_table_pick {14 21}}
  {input 1430 issue_table_pick {15 31}}
  {input 1435 issue_table_pick {1 26}}
  {input 1445 issue_table_pick {3 20}}
  {input 1450 issue_table_pick {10 30}}
  {input 1455 issue_table_pick {18 27}}
  {input 1465 issue_table_pick {8}}
  {input 1470 issue_table_pick {0 2 12-13 25}}
  {input 305 issue_table_read_entry {0}}
  {input 320 issue_table_read_entry {1}}
  {input 340 issue_table_read_entry {2}}
  {input 350 issue_table_read_entry {3}}
  {input 380 issue_table_read_entry {4}}
  {input 420 lock_table_block {31}}
  {input 445 lock_table_block {30}}
  {input 460 lock_table_block {0-1 11}}
  {input 470 lock_table_block {15-17 19}}
  {input 475 lock_table_block {2-10 12-14 18 20-29}}
  {input 845 maint_ingress_init_done {}}
  {input 1050 pipe_ingress_outcome_p3 {11-15}}
  {input 1130 pipe_ingress_outcome_p3 {0}}
  {input 1170 pipe_ingress_outcome_p3 {1}}
  {input 1190 pipe_ingress_outcome_p3 {2}}
  {input 1275 pipe_ingress_outcome_p3 {3}}
  {input 1300 pipe_ingress_outcome_p3 {5}}
  {input 1340 pipe_ingress_outcome_p3 {4}}
  {input 1350 pipe_ingress_outcome_p3 {16}}
  {input 1400 pipe_ingress_outcome_p3 {7}}
  {input 1425 pipe_ingress_outcome_p3 {8}}
  {input 1450 pipe_ingress_outcome_p3 {6}}
  {input 1465 pipe_ingress_outcome_p3 {10}}
  {input 1535 pipe_ingress_outcome_p3 {9}}
  {output 1005 table_credit_free {}}
  {output 955 table_ingress_accept_index {1}}
  {output 1005 table_ingress_accept_index {0}}
  {output 1020 table_ingress_accept_index {2}}
  {output 1035 table_ingress_accept_index {3}}
  {output 1050 table_ingress_accept_index {4}}
  {output 1315 table_ingress_space {}}
  {output 875 table_issue_free {11}}
  {output 895 table_issue_free {13}}
  {output 900 table_issue_free {0 2 25}}
  {output 905 table_issue_free {27}}
  {output 910 table_issue_free {12}}
  {output 930 table_issue_free {29}}
  {output 935 table_issue_free {31}}
  {output 940 table_issue_free {6 30}}
  {output 945 table_issue_free {15}}
  {output 950 table_issue_free {28}}
  {output 955 table_issue_free {1}}
  {output 960 table_issue_free {18}}
  {output 965 table_issue_free {8 10 21}}
  {output 970 table_issue_free {20 26}}
  {output 975 table_issue_free {16 22 24}}
  {output 985 table_issue_free {9}}
  {output 990 table_issue_free {23}}
  {output 995 table_issue_free {5 19}}
  {output 1000 table_issue_free {3 7}}
  {output 1025 table_issue_free {14 17}}
  {output 1035 table_issue_free {4}}
  {output 965 table_issue_read_req {5}}
  {output 985 table_issue_read_req {0-4 6-9 13-18 23-34}}
  {output 995 table_issue_read_req {10-12 19-22}}
  {output 1005 table_issue_read_req {51-78}}
  {output 1025 table_issue_read_req {79}}
  {output 1065 table_issue_read_req {35-41 43-49}}
  {output 1075 table_issue_read_req {42 50}}
  {output 1160 table_issue_ready {5-6 12-14 22}}
  {output 1165 table_issue_ready {2-4 7-10 15-21 23-29}}
  {output 1170 table_issue_ready {1}}
  {output 1175 table_issue_ready {0 11}}
  {output 1180 table_issue_ready {30}}
  {output 1200 table_issue_ready {31}}
  {output 1085 table_issue_valid {6}}
  {output 1090 table_issue_valid {4}}
  {output 1095 table_issue_valid {0}}
  {output 1100 table_issue_valid {20 31}}
  {output 1105 table_issue_valid {25}}
  {output 1110 table_issue_valid {2 11 15 19 28-30}}
  {output 1115 table_issue_valid {1 8 12 23-24 26}}
  {output 1120 table_issue_valid {3 7 9-10 13 18}}
  {output 1125 table_issue_valid {5 14 16-17 21-22 27}}
  {output 880 table_lock_in_flight {18}}
  {output 890 table_lock_in_flight {27}}
  {output 895 table_lock_in_flight {12-13}}
  {output 905 table_lock_in_flight {30}}
  {output 915 table_lock_in_flight {2 22}}
  {output 920 table_lock_in_flight {6 26}}
  {output 925 table_lock_in_flight {1 8 10 24}}
  {output 930 table_lock_in_flight {3}}
  {output 935 table_lock_in_flight {25}}
  {output 940 table_lock_in_flight {4 28}}
  {output 945 table_lock_in_flight {20-21}}
  {output 955 table_lock_in_flight {23}}
  {output 960 table_lock_in_flight {5 29}}
  {output 965 table_lock_in_flight {11 14 17}}
  {output 970 table_lock_in_flight {7 9 15 31}}
  {output 975 table_lock_in_flight {0 19}}
  {output 995 table_lock_in_flight {16}}
  {output 1045 table_lock_set {126}}
  {output 1055 table_lock_set {135 206}}
  {output 1060 table_lock_set {192 197}}
  {output 1065 table_lock_set {119 131-132 193 195}}
  {output 1070 table_lock_set {28 46-47 96 113 118 121-122 124}}
  {output 1075 table_lock_set {97 143}}
  {output 1080 table_lock_set {51 105 117 142}}
  {output 1085 table_lock_set {65 90 139 145 176 182 226 230 238-239 241 247 250}}
  {output 1090 table_lock_set {6 21 33 39 60 89 144 148-149 173 248 252}}
  {output 1095 table_lock_set {7 18 32 34-38 45 61 80-81 112 114-115 140 174-175 183 203}}
  {output 1100 table_lock_set {40 70 82-87 138 170 201}}
  {output 1105 table_lock_set {16-17 23 41 43 104 106 108-110 164 202 209-211 253}}
  {output 1110 table_lock_set {20 53-54 78 111 123 127 134 141 152-159 178-179 188 208 212-216}}
  {output 1115 table_lock_set {9-10 13-15 19 22 30 42 44 49 52 73-74 76-77 116 120 125 128-130 133 136 169 172 194 207 217 220 249 255}}
  {output 1120 table_lock_set {11-12 27 48 50 55 75 99 102 107 137 151 165-166 168 177 180 191 196 198-199 205 222 240 251 254}}
  {output 1125 table_lock_set {8 26 67 200 204 218 221 223 225 227 233 242}}
  {output 1130 table_lock_set {3 25 29 56 62 64 79 88 94 146-147 150 160 162 186 190 219 228-229 232}}
  {output 1135 table_lock_set {24 31 58-59 68 72 91-93 163 167 171 181 184-185 187 189 224 236 243-246}}
  {output 1140 table_lock_set {0 66 71 98 100 103 161 234-235 237}}
  {output 1145 table_lock_set {63 69 95 101}}
  {output 1150 table_lock_set {57 231}}
  {output 1155 table_lock_set {1-2 4-5}}
  {input 525 wake {3-4 19-20 35-36 51-52}}
  {input 530 wake {12 28 44 60}}
  {input 535 wake {6-8 13 15-16 22-24 29 31-32 38-40 45 47-48 54-56 61 63-64}}
  {input 540 wake {5 21 37 53}}
  {input 545 wake {10 14 17-18 25-26 30 33-34 41-42 46 50 58 62 65-66}}
  {input 550 wake {9 11 27 43 49 57 59}}
  {input 640 wake {115}}
  {input 650 wake {75}}
  {input 655 wake {84 99}}
  {input 660 wake {79 100 104 108 116}}
  {input 665 wake {76 80-81 87-88 92 107 119}}
  {input 670 wake {67 83 85-86 95-96 103 112 117-118 120-121 129}}
  {input 675 wake {77-78 93 102 111 114}}
  {input 680 wake {74 89-90 94 97 106}}
  {input 685 wake {101 105 109-110 113 122 127-128}}
  {input 690 wake {91}}
  {input 695 wake {68 71-72}}
  {input 700 wake {70}}
  {input 705 wake {69 73}}
  {input 710 wake {125}}
  {input 715 wake {98}}
  {input 720 wake {82 126 130}}
  {input 725 wake {123}}
  {input 745 wake {124}}
  {input 750 wake {1}}
  {input 755 wake {0}}
  {input 950 wake {2}}
}
dict set part_port_budgets sfl_wdb {
  {input 840 data_ingress_wdb_free_p5 {5}}
  {input 845 data_ingress_wdb_free_p5 {0-4}}
  {input 415 data_ingress_wdb_read_p4 {5}}
  {input 975 data_ingress_wdb_read_p4 {0-4}}
  {output 1060 ingress_mshr_wdb_grant {}}
  {output 1605 ingress_pipe_stall_req {}}
  {output 1215 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {output 1220 ingress_wdb_rdata {3}}
  {output 1225 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {output 1230 ingress_wdb_rdata {4}}
  {output 1235 ingress_wdb_rdata {2}}
  {output 1250 ingress_wdb_rdata {14 19-22 36-38 51-54 57-58 62-63 68-70}}
  {output 1255 ingress_wdb_rdata {12-13 15 17-18 23 27 31 39 44-47 49-50 55-56 60-61 71}}
  {output 1260 ingress_wdb_rdata {25-26 28-30}}
  {output 1265 ingress_wdb_rdata {33-35}}
  {output 1270 ingress_wdb_rdata {10 65-67}}
  {output 1275 ingress_wdb_rdata {8-9 11 16 24 32 40-43 48 59 64}}
  {input 1285 ingress_wdb_store {}}
  {input 1255 ingress_wdb_store_data {0-7 72-583}}
  {input 1360 ingress_wdb_store_data {8-10 71}}
  {input 1390 ingress_wdb_store_data {11-70}}
  {input 810 mshr_ingress_wdb_free {5}}
  {input 830 mshr_ingress_wdb_free {0 2-3}}
  {input 835 mshr_ingress_wdb_free {1 4}}
  {input 635 mshr_ingress_wdb_read {5}}
  {input 1105 mshr_ingress_wdb_read {0-4}}
  {output 560 wdb_busy {0-31}}
  {output 525 wdb_credit_free_count {0}}
  {output 705 wdb_credit_free_count {1}}
  {output 1275 wdb_ingress_space {}}
  {output 1105 wdb_ingress_store_index {0}}
  {output 1145 wdb_ingress_store_index {3-4}}
  {output 1150 wdb_ingress_store_index {1-2}}
}
# END GENERATED PART BUDGETS sfl_ingress
# BEGIN GENERATED PART BUDGETS sfl_data_array
# Written by syn/port_budget.py --parent sfl_data_array from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_data_access {
  {output 945 access_read_cmd_p4 {75-76}}
  {output 950 access_read_cmd_p4 {31-32 77-78}}
  {output 960 access_read_cmd_p4 {0-30 33-74 79-86}}
  {output 1045 access_read_cmd_p4 {87}}
  {output 630 access_way_addr_fill {6}}
  {output 640 access_way_addr_fill {0-5 7}}
  {output 1000 access_way_addr_held {0-7}}
  {output 1010 access_way_addr_p4 {0-7}}
  {output 715 access_way_addr_p7 {0-7}}
  {output 430 access_way_select {39 79}}
  {output 440 access_way_select {4 9 14 78}}
  {output 445 access_way_select {19 44 49 54 63 68 73}}
  {output 450 access_way_select {59 64}}
  {output 455 access_way_select {29 34 69 74}}
  {output 460 access_way_select {18 23 28 33 38 43 48 53 58}}
  {output 465 access_way_select {3 8 13 24}}
  {output 645 access_way_select {1 6 11 16 21 36 56 76}}
  {output 650 access_way_select {26 31 41 46 51 61 66 71}}
  {output 735 access_way_select {5 15 35 55}}
  {output 740 access_way_select {0 10 20 25 30 40 45 50}}
  {output 745 access_way_select {70}}
  {output 750 access_way_select {60 65 75}}
  {output 995 access_way_select {37 77}}
  {output 1000 access_way_select {22 62}}
  {output 1005 access_way_select {2 7 12 42 47 52}}
  {output 1010 access_way_select {17 57}}
  {output 1015 access_way_select {32 72}}
  {output 1020 access_way_select {27 67}}
  {output 430 access_way_word_fill {431}}
  {output 445 access_way_word_fill {71 359 575}}
  {output 455 access_way_word_fill {215}}
  {output 465 access_way_word_fill {287}}
  {output 475 access_way_word_fill {503}}
  {output 485 access_way_word_fill {143}}
  {output 495 access_way_word_fill {427}}
  {output 510 access_way_word_fill {573}}
  {output 515 access_way_word_fill {281 283 353 570 572}}
  {output 520 access_way_word_fill {64-65 211 428-429 501}}
  {output 525 access_way_word_fill {68 208-209 213 280 356 424 426 499 571}}
  {output 530 access_way_word_fill {67 212 425 569}}
  {output 535 access_way_word_fill {137 354 357}}
  {output 540 access_way_word_fill {355 497}}
  {output 545 access_way_word_fill {282 285 352 496 500}}
  {output 550 access_way_word_fill {66 69 136 138 498 568}}
  {output 555 access_way_word_fill {139 210}}
  {output 560 access_way_word_fill {140-141}}
  {output 565 access_way_word_fill {284}}
  {output 575 access_way_word_fill {70 502}}
  {output 585 access_way_word_fill {574}}
  {output 595 access_way_word_fill {214 286 358 430}}
  {output 620 access_way_word_fill {142}}
  {output 655 access_way_word_fill {394}}
  {output 670 access_way_word_fill {177 251 265 293 367 378 432 522 541 545}}
  {output 675 access_way_word_fill {1 7 402 450 511 533}}
  {output 680 access_way_word_fill {41 47 73 77 79 125 149 171 220 253 256 269-270 292 346-347 364 371 386 388 404 406 409-410 418 436 440 453 465 475 483 508 546 548}}
  {output 685 access_way_word_fill {24 33 53 60 72 105 132 151 155 181 185 193 197 204 248 306 361-362 374 382 469 473 504 553}}
  {output 690 access_way_word_fill {4 6 8 11 14 18 26 46 57 59 76 94 101 109 115 134 152 162-163 178 203 207 219 221 223 227 267 271 290 304 308 312 316 335 373 376 379 381 393 396 403 405 411 417 433 438-439 444 451 472 476 489-492 505-506 513 515 518 523 530 532 535 554 559-560 562}}
  {output 695 access_way_word_fill {3 5 9 15 19 37 45 55 61 63 78 80-81 84 89 107 113 118 121 123-124 130 144-146 172 179-180 182 186 191 196 205 217 226 228 236 249 266 276 294 299 305 307 321 329-330 337 339 348 363 368-370 375 380 383-384 389-391 401 413 415 420 435 437 441 443 454 459 461 467 480-482 484 509 516 528 536-537 549 555 564}}
  {output 700 access_way_word_fill {12 34 40 42 48 129 133 153 183 195 198-199 202 206 231 259 274 297 310-311 319 323 446 470 514 520 529 534 542 557 561}}
  {output 705 access_way_word_fill {0 2 10 13 16-17 20-23 25 27-31 35-36 38-39 43-44 49-52 54 58 62 74-75 82-83 85-88 90-93 95-98 100 102-104 106 108 110-112 114 116-117 119-120 122 126-128 131 135 148 154 156-159 161 164-167 169-170 174-176 184 187-190 192 194 200-201 216 222 224-225 229-230 233-235 237 239 241-247 250 252 254-255 257-258 260-264 268 272-273 275 277-279 288-289 291 295-296 298 300-302 309 313-315 317-318 320 322 324-328 331-334 336 338 340 342-345 349-351 360 365-366 372 377 385 387 392 395 397-400 407 412 414 416 419 421-423 434 442 445 447-449 452 455 457-458 460 462 464 466 468 471 474 477-479 486 493-495 507 510 512 517 519 521 524-527 531 538-540 543-544 547 550-552 556 558 563 565-567}}
  {output 710 access_way_word_fill {32 56 99 147 150 160 168 173 218 232 238 240 303 341 408 456 463 485 487-488}}
  {output 1010 access_way_word_held {0-575}}
  {output 1010 data_ingress_wdb_read_p4 {0-4}}
  {output 1565 data_ingress_wdb_read_p4 {5}}
  {output 1110 data_mshr_fill_ready {}}
  {output 1570 data_pipe_stall_req {}}
  {input 370 mshr_data_fill {522}}
  {input 375 mshr_data_fill {520-521 523}}
  {input 430 mshr_data_fill {532}}
  {input 665 mshr_data_fill {40 64 139 152 160 447-448}}
  {input 670 mshr_data_fill {31 82 88 93 95-97 99 103-104 108 111 114 126 142 153 158 161 165 176 182 202 216-217 222-225 231 256 261 279 285 289 314 316-320 368 376 409 415-418 420 422-423 426 428 431 445-446}}
  {input 675 mshr_data_fill {8 18 21 25 28-29 33 35-36 38-39 43-44 46-47 51-52 56-60 62 66 70 75 83 85-87 90-91 98 100 102 106 110 112 116-117 119-120 122 127-128 131 135 146 148-151 156-157 159 166-168 179-181 184 192-193 200 206 209 213-214 218-219 221 226 228-229 234 236 238-239 242 244-248 252 257 259 262-263 265 267 271 274 276-278 290 293-294 296 298 300-304 307-310 312 321 325-328 333-334 340 345 353 355 360 363 365-367 375 380 382 384 387 389-391 394 402 405 407-408 412 424 434 437-439 453-455 459 462 464 466 469 471 473 476-479 483 490-492 495-496 499 502-504 508 510 515 517-519}}
  {input 680 mshr_data_fill {10 20 24 30 37 42 48 50 74 92 129 133 140 145 162 175 186-187 190-191 194 198 208 215 227 230 241 243 258 264 272-273 286-287 291 295 299 406 430 472 481 486 494 509 513}}
  {input 690 mshr_data_fill {11 138 507}}
  {input 695 mshr_data_fill {23 27 45 53 63 69 71 78 80 89 124 136-137 164 171-172 174 183 188 210 250 281 306 315 331 336-338 343 351-352 358-359 383 395 401 414 419 421 440-442 444 461}}
  {input 700 mshr_data_fill {12-14 16-17 19 22 34 54 67 76 81 84 94 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 205 207 211-212 220 233 251 255 260 270 275 280 283-284 292 297 305 311 313 324 341 344 347-349 357 369 371 379 381 385 388 393 397-399 403-404 411 427 432 436 451-452 457 465 468 470 480 482 488-489 501 506 511-512 516}}
  {input 705 mshr_data_fill {26 65 101 170 266 288 361 364 373 449-450 458 467 475 484 487 514}}
  {input 715 mshr_data_fill {32 72 173 189 329-330 350 429 505}}
  {input 720 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 185 196 232 237 240 268 282 339 342 400 413 425 433 443 456 498 500}}
  {input 725 mshr_data_fill {49 55 73 79 163 204 253-254 322-323 332 354 356 372 374 377-378 386 396}}
  {input 730 mshr_data_fill {1-2 5-6 370 410 435 460 463}}
  {input 735 mshr_data_fill {3-4}}
  {input 740 mshr_data_fill {9 15 485 493}}
  {input 745 mshr_data_fill {169 235 249 335 346 392 497}}
  {input 750 mshr_data_fill {269 474}}
  {input 755 mshr_data_fill {7}}
  {input 770 mshr_data_fill {362}}
  {input 775 mshr_data_fill {0}}
  {input 875 mshr_data_fill {524-529 531}}
  {input 895 mshr_data_fill {530}}
  {input 1030 pipe_data_cmd_p3 {26-30}}
  {input 1035 pipe_data_cmd_p3 {1-12}}
  {input 1065 pipe_data_cmd_p3 {86}}
  {input 1085 pipe_data_cmd_p3 {79 84}}
  {input 1090 pipe_data_cmd_p3 {0 85}}
  {input 1095 pipe_data_cmd_p3 {80-83}}
  {input 1165 pipe_data_cmd_p3 {24}}
  {input 1185 pipe_data_cmd_p3 {13}}
  {input 1245 pipe_data_cmd_p3 {15}}
  {input 1345 pipe_data_cmd_p3 {17}}
  {input 1350 pipe_data_cmd_p3 {16 18-20}}
  {input 1520 pipe_data_cmd_p3 {32}}
  {input 1535 pipe_data_cmd_p3 {21}}
  {input 1545 pipe_data_cmd_p3 {14 22-23 87}}
  {input 1555 pipe_data_cmd_p3 {25 31}}
  {input 1565 pipe_data_cmd_p3 {76-77}}
  {input 1585 pipe_data_cmd_p3 {75}}
  {input 1600 pipe_data_cmd_p3 {78}}
  {input 1620 pipe_data_cmd_p3 {41-47}}
  {input 1625 pipe_data_cmd_p3 {48}}
  {input 1635 pipe_data_cmd_p3 {33-39}}
  {input 1640 pipe_data_cmd_p3 {40}}
  {input 1655 pipe_data_cmd_p3 {49-74}}
  {input 995 pipe_stall {}}
  {input 330 write_access_stage_p7 {0 2}}
  {input 335 write_access_stage_p7 {3}}
  {input 340 write_access_stage_p7 {1}}
  {input 395 write_access_stage_p7 {12}}
  {input 670 write_access_stage_p7 {4-11}}
  {input 955 write_access_word_p7 {0-575}}
}
dict set part_port_budgets sfl_data_read {
  {input 935 access_read_cmd_p4 {87}}
  {input 1020 access_read_cmd_p4 {0-30 33-74 79-86}}
  {input 1030 access_read_cmd_p4 {31-32 77-78}}
  {input 1035 access_read_cmd_p4 {75-76}}
  {output 935 data_err_event {86}}
  {output 955 data_err_event {0 11-12 85 87}}
  {output 960 data_err_event {28-39 43-84}}
  {output 965 data_err_event {1-4 8-10 13-15}}
  {output 1020 data_err_event {5-7 16-27 40-42 88}}
  {output 1050 data_err_event {89}}
  {output 1135 data_ingress_wdb_free_p5 {0-4}}
  {output 1140 data_ingress_wdb_free_p5 {5}}
  {output 285 data_rsp_push_p5 {24}}
  {output 290 data_rsp_push_p5 {10 39 70}}
  {output 305 data_rsp_push_p5 {11}}
  {output 310 data_rsp_push_p5 {25 56}}
  {output 315 data_rsp_push_p5 {37 40 53-55 68 71}}
  {output 320 data_rsp_push_p5 {22}}
  {output 325 data_rsp_push_p5 {38 42 45 62-64}}
  {output 330 data_rsp_push_p5 {9 15-18 23 27 30-33 46-48 58 69}}
  {output 335 data_rsp_push_p5 {12 61}}
  {output 340 data_rsp_push_p5 {19 34 65}}
  {output 345 data_rsp_push_p5 {59-60 84 86}}
  {output 350 data_rsp_push_p5 {8 13 21 29 35-36 43-44 66-67}}
  {output 355 data_rsp_push_p5 {14 20 28 98 168 184 199 284 312}}
  {output 360 data_rsp_push_p5 {73 99 102-103 136 139 143 145 149 153-155 160 164 169 171-173 175 190-191 272-273 285 287 297-298 300 302-303 313 318-319}}
  {output 365 data_rsp_push_p5 {1 41 140 144 147-148 150 156-157 174 188-189 192 268-269 281 286 288 299 301 314 317}}
  {output 370 data_rsp_push_p5 {26 76 85 92 97 100 107 170 178-180 183 267 276 279-280 289 292-295 304 311}}
  {output 375 data_rsp_push_p5 {50-52 77 82 91 105-106 112 121-123 128 137-138 151-152 166-167 177 181-182 271 296 306-307 310 320 327}}
  {output 380 data_rsp_push_p5 {72 163 165 176 305 308-309}}
  {output 385 data_rsp_push_p5 {57 80-81 95-96 110-111 113-114 116-119 126-127 162}}
  {output 390 data_rsp_push_p5 {49 74 83 87-88 101 115 141-142 158-159 185-187 270 282-283 315-316 333-334 342 344 347-348 357 359 363 390}}
  {output 395 data_rsp_push_p5 {146 161 195-197 241 332 336 338 343 346 351-353 361 364 366 368 379 382 456 469 484 500}}
  {output 400 data_rsp_push_p5 {4 193-194 198 243 256 264-266 274-275 278 330 358 388 391 461-462 468 475-477 483 490-492 506 508}}
  {output 405 data_rsp_push_p5 {75 78-79 89-90 93-94 104 108-109 120 124-125 135 209 224 239 242 246-247 255 277 290-291 321-326 367 384 466-467 481-482 496 498 512}}
  {output 410 data_rsp_push_p5 {0 202 216 218 223 231 233 394 397 406 409-411 413 421 425-426 441 443-444 452 499}}
  {output 415 data_rsp_push_p5 {130-131 133 206-208 221 230 236 238 252 393 396 408 423 438 454 457 463 478 493 497 509}}
  {output 420 data_rsp_push_p5 {129 132 134 201 210-211 215 222 225-227 249 254 329 331 340-341 345 349 355-356 360 362 369-370 373 376-378 380 386-387 389 400-402 415-416 429-432 437 446-447 459 488}}
  {output 425 data_rsp_push_p5 {203 212 214 229 232 237 240 253 337 339 354 383 385 398 404-405 420 428 439 450-451 458 470-473 485-487 501-503}}
  {output 430 data_rsp_push_p5 {200 213 228 244-245 365 392 460 474 489 504-505 507}}
  {output 435 data_rsp_push_p5 {2 328 335 371-372 374-375 412 418-419 442 449 464-465 494 510-511}}
  {output 440 data_rsp_push_p5 {3 204-205 217 219 234 248 263 350 381 395 424 427 440 479-480 495}}
  {output 445 data_rsp_push_p5 {7 250 403 407 422 434-436 453 455}}
  {output 450 data_rsp_push_p5 {220 235 251 260 417}}
  {output 455 data_rsp_push_p5 {257 261 399 414 445 448 516-517 519}}
  {output 460 data_rsp_push_p5 {259 433 513 518}}
  {output 465 data_rsp_push_p5 {5 514-515}}
  {output 475 data_rsp_push_p5 {6}}
  {output 480 data_rsp_push_p5 {262}}
  {output 485 data_rsp_push_p5 {258}}
  {output 870 data_rsp_push_p5 {533}}
  {output 950 data_rsp_push_p5 {520-532}}
  {output 1125 data_rsp_push_valid_p5 {}}
  {output 240 data_wbb_data_p5 {74 103}}
  {output 245 data_wbb_data_p5 {88 134}}
  {output 250 data_wbb_data_p5 {89}}
  {output 255 data_wbb_data_p5 {75 86 104 118 120 135}}
  {output 265 data_wbb_data_p5 {73 80 82 94 101-102 106 112 117 119 128 132}}
  {output 270 data_wbb_data_p5 {79 81 87 91 95-97 109 111 122 126-127 129 133}}
  {output 275 data_wbb_data_p5 {76 110 125}}
  {output 280 data_wbb_data_p5 {83-84 98 100 130 148 150}}
  {output 285 data_wbb_data_p5 {72 77 85 93 99 107-108 123-124 131 137 163 236 348 377}}
  {output 290 data_wbb_data_p5 {1 78 92 162 166-167 203 207 209 213 217 224 228 232 237 239 248 254-255 263 349 361-362 364 376}}
  {output 295 data_wbb_data_p5 {105 115 136 141 186-187 200 208 211-212 218-219 233 235 238 241 245-247 253 332-333 336-337 345 350-352 363 365-368 378 381-383}}
  {output 300 data_wbb_data_p5 {90 121 140 144 146 149 155-156 161 164 169-171 176 180 185 191-192 202 204 214-216 220-221 226 229 231 234 242-244 252 256 331 340 343-344 353 356-360 370-371 374-375 384 391}}
  {output 305 data_wbb_data_p5 {113-114 116 174 190 201 227 230 240 259 335 369 372-373 397-398 411 428 454}}
  {output 310 data_wbb_data_p5 {4 145 159-160 175 177-179 181-183 334 346-347 379-380 396 400 412 548}}
  {output 315 data_wbb_data_p5 {138 147 151-152 165 205-206 210 222-223 225 249-251 260-261 305-306 310-311 402 406-408 410 415-417 421 423 425 427 430 432 443 446 520 533 540 564}}
  {output 320 data_wbb_data_p5 {139 142-143 153-154 157-158 168 172-173 184 188-189 199 257-258 262 294-295 307 320 328-330 338-339 341-342 354-355 394 422 431 448 452 455 460 525-526 531-532 539 541 546-547 554-556 562 570 572}}
  {output 325 data_wbb_data_p5 {0 265-266 273 279-280 282 288 290 297 303 319 385-390 461 464-465 473-475 477 489-490 505 507-508 516 530 545 560 563 576}}
  {output 330 data_wbb_data_p5 {193-198 270-272 275 285 287 291 293 300 302 316 457-458 470 472 485 487 501-502 518 521 523 527 542 552 557 561 565 573}}
  {output 335 data_wbb_data_p5 {267 274 276 278 286 289 296 304 313 317-318 393 395 403-405 409 413 418-420 424 426 433-435 437 439-442 444 449-451 453 466 469 479-480 484 493-496 510-511 534-535 537 550 566-567}}
  {output 340 data_wbb_data_p5 {3 264 277 281 292 301 308-309 312 327 392 401 414 429 436 445 447 456 459 462 468 482-483 492 503 506 513-515 519 522 524 536 538 549 551 553 558 568-569 571}}
  {output 345 data_wbb_data_p5 {2 283 399 438 476 504 528-529 543-544 559 574-575}}
  {output 350 data_wbb_data_p5 {7 268-269 298 314 463 467 471 478 486 488 491 497-500 517}}
  {output 355 data_wbb_data_p5 {5 284 299 315 321 324-325 481 512 580-581 583}}
  {output 360 data_wbb_data_p5 {6 323 509 577-579 582}}
  {output 370 data_wbb_data_p5 {326}}
  {output 375 data_wbb_data_p5 {322}}
  {output 615 data_wbb_data_p5 {8-71}}
  {output 950 data_wbb_data_p5 {584-588}}
  {output 1045 data_wbb_data_p5 {589}}
  {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
  {input 710 ingress_wdb_rdata {10-11 65-67}}
  {input 715 ingress_wdb_rdata {33-34}}
  {input 720 ingress_wdb_rdata {25 28-29 35}}
  {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
  {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
  {input 745 ingress_wdb_rdata {2}}
  {input 750 ingress_wdb_rdata {4}}
  {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {input 760 ingress_wdb_rdata {3}}
  {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {input 995 pipe_stall {}}
  {output 990 read_way_sub_bank_p5 {}}
  {output 1060 read_write_line_p6 {134}}
  {output 1070 read_write_line_p6 {1}}
  {output 1085 read_write_line_p6 {9 283 313 335}}
  {output 1095 read_write_line_p6 {501}}
  {output 1100 read_write_line_p6 {4 7}}
  {output 1105 read_write_line_p6 {137 509}}
  {output 1110 read_write_line_p6 {0 15 57 179 289 364-365 373 399 441}}
  {output 1115 read_write_line_p6 {3 5-6 18 445}}
  {output 1120 read_write_line_p6 {181}}
  {output 1125 read_write_line_p6 {2}}
  {output 1130 read_write_line_p6 {19 68 74-75 99 132 227 268 297 314 361 386}}
  {output 1135 read_write_line_p6 {12-13 27 29 37 45 53 58 61 70 72 78 108 116 124-125 163 205 264 269 272 275-277 290 299 316 322 328 336 359 363 367 372 374 382 388 390 421 425 429 452 463 505 510-511}}
  {output 1140 read_write_line_p6 {120-121 155 323 368}}
  {output 1150 read_write_line_p6 {154}}
  {output 1155 read_write_line_p6 {8 14 38 41 60 65-66 73 79 84 86 88-89 100-101 109 113 117 119 129 139 148 152 166-167 220 235 243 258 260 265 282 284 293 298 306-307 315 321 332 339 341-342 354-357 362 369-371 375 385 387 389 406 442 454 457 497-498}}
  {output 1160 read_write_line_p6 {10-11 16-17 20-26 28 30-32 34-36 39-40 42-44 46-52 55-56 59 63-64 67 69 71 76-77 80-83 85 87 90-91 93-96 98 102-107 110-111 114-115 118 122-123 126-128 130-131 133 135 180 214-216 222 224 244-246 254-255 262 266-267 270-271 273-274 278 280-281 285-286 288 291-292 294-295 300-303 305 308-310 317-319 324-327 329-331 333-334 337 340 343-352 358 360 366 376-381 383-384 391 417 420 423-424 427 431 437 440 448 451 455 458 465-466 499 502-503}}
  {output 1165 read_write_line_p6 {33 54 62 92 97 112 249 252-253 279 287 296 304 311-312 320 338 353}}
  {output 1175 read_write_line_p6 {147 164 193 394}}
  {output 1180 read_write_line_p6 {136 150 162 165 177 182-184 186 194 196-198 200-202 204 206-208 211-213 218-219 221 223 226 228-231 238 250 257 259 261 263 393 397 400-401 403 407-408 414 418-419 422 430 433-434 438 443 446 449-450 453 456 459-461 486 489 493 504 507 512-514}}
  {output 1185 read_write_line_p6 {138 140 143-144 146 149 151 153 156-161 168-170 172-176 178 192 195 199 203 209-210 217 225 232-234 236-237 239-242 247-248 251 392 395-396 398 402 404-405 409-413 415-416 426 428 432 435-436 439 444 447 462 464 467-480 482-485 487-488 490-492 494-496 500 506 508 515-519}}
  {output 1190 read_write_line_p6 {141-142 145 171 185 187-191 256 481}}
  {output 960 read_write_stage_p6 {0-11}}
  {output 1045 read_write_stage_p6 {12}}
  {input 375 way_read_word_p5 {846 1998}}
  {input 380 way_read_word_p5 {241 272 817 848 1393 1424 2545 2576 3150 4302}}
  {input 385 way_read_word_p5 {270 828 842 1422 1969 1980 2000 3121 3152 3697 3728 4273 4304 6602}}
  {input 390 way_read_word_p5 {266 2570 2574 3132 3146 3726 4284 4874 4876 5268 5450 6026-6027 6420 6603 7572 7754 8330 8724 8906}}
  {input 395 way_read_word_p5 {252 1404 2567 3143 3708 4871 4875 5451-5452 6025 7178 7180 7756}}
  {input 400 way_read_word_p5 {235 237 261 263 811 813 837 839 1387 1389 1418 1963 1965 1994 2539 2541 2556 2565 3115 3117 3141 3691 3693 4869 4873 4877 5449 5453 6029 6601 6605 7757 8909}}
  {input 405 way_read_word_p5 {3722 4267 4269 4298 4700 4719 4862 4866 4868 5276 5295 5438 6014 6028 6590 6604 7170 7172 7181 8331 8333 8907}}
  {input 410 way_read_word_p5 {87 255 271 826 831 847 1239 1413 1415 1423 1989 1991 1999 3717 3719 3727 4293 4295 4849 4879-4880 5455 5852 6001 6032 6428 6577 6607-6608 7023 7162 7175 7177 7179 7183 7599 7738 7755 8329 8332 8908}}
  {input 415 way_read_word_p5 {86 111 224 234 239 250 265 267 687 800 810 815 829 841 843 1235 1238 1244 1254 1378 1386 1391 1811 1820 1830 1954 1967 1981 2390-2392 2415 2538 2543 2554 2559 2575 3114 3119 3130 3135 3151 3542-3544 3695 4124 4303 4692 4696 4842 4845 4847 4858 4878 5425 5434 5437 5445 5447 5454 5456 5844 5848 5994 5999 6030 6424 6575 6589 6597 6599 6606 6818 6996 6998 7146 7173 7753 7759 8150 8298 8318 8322 8324 8894 8905 8911 9122}}
  {input 420 way_read_word_p5 {88 102 240 253 264 481-482 486 662 670 676 678 816 1057 1062 1240 1405 1411 1416-1417 1814 1828 1962 1987 1993 1997 2214 2528 2557 2568-2569 2966 2980 2991 3104 3133 3145 3539 3548 3682 3690 3709 3720-3721 4115 4118 4132 4258 4266 4271 4285 4297 4694 4859 4861 4865 5090 5272 5421 5424 5439 5441 5666 5846 6013 6023 6573 6576 7004 7151 7153 7163 7165-7166 7169 7184 7580 7741-7743 8148 8303 8305 8317 8336 8879 8881 8893 8912}}
  {input 425 way_read_word_p5 {94 226 251 259 269 663 668 830 835 844 1373 1376 1392 1402-1403 1407 1420-1421 1633-1634 1638 1815 1949 1952 1968 1978 1983 1996 2209-2210 2398 2571 2786 2974 3147-3149 3677 3707 3725 3938 4253 4287 4301 4514 4848 4860 4863 5093 5095 5271 5418 5436 5669 5671 5871 6000 6011-6012 6021 6247 6423 6447 6570 6588 6591 6817 6823 7152 7167 7182 7394 7722 7728-7729 7745 7758 7760 7970 7975 8152 8156 8304 8314-8315 8319 8334-8335 8546 8732 8874 8880 8890 8895 8910}}
  {input 430 way_read_word_p5 {83 92 100 254 274 659 802 827 838 840 845 1234 1252 1419 1426 1810 1979 1990 1992 1995 2002 2387 2396 2404 2544 2555 2558 2572-2573 2785 2790 2963 2968 2972 3120 3134 3361-3362 3366 3538 3558 3706 3711 3724 4114 4120 4134 4282 4300 4513 4834 5435 5443 5665 5842 5858 5981 5984 5995 5997 6010 6015 6018 6020 6245 6418 6434 6557 6560 6586 6610 6821 7000 7149 7399 7574 7576 7727 7739 7749 7751 7969 8146 8175 8288 8551 8722 8726 8728 8751 8864 8901 8903 9121 9127}}
  {input 435 way_read_word_p5 {128 243 258 260 262 664 704 819 850 1246 1410 1412 1414 1710 1807 1816 1822 1839 1982 1986 1988 2286 2406 2547 2566 2578 2967 2982 3131 3142 3144 3154 3556 3696 3715 3718 3730 3937 3942 4014 4119 4272 4283 4291 4294 4296 4306 4518 4590 4714 4825 4829 4843 5078 5270 5354 5401 5405 5410 5442 5444 5654 5843 5866 5977 6031 6318 6419 6422 6442 6506 6587 6894 7133 7164 7382 7575 7709 7725 7740 7747 7958 8162 8316 8325 8327 8727 8738 8810 8877 8891-8892 8914}}
  {input 440 way_read_word_p5 {82 84-85 109 112 257 275 490 658 660-661 671 685 688 797 834 836 851 997 1066 1229 1231 1236 1291 1406 1427 1805 1812-1813 1867 2003 2149 2217 2530 2563 2794 3106 3123 3139 3301 3370 3541 3550 3680 3710 4126 4143 4256 4286 4691 4693 4695 4715 4832-4833 4867 5029 5058 5079 5267 5278 5290 5367 5408-5409 5419 5459 5605 5634 5655 5837 5839 5847 5864 5867 5888 5899 5986 6007 6019 6134 6175 6181 6210 6231 6242 6413 6415 6430 6443-6444 6475 6519 6562 6571 6583 6594-6596 6600 6611 6710 6757 6786 6807 7055 7136-7137 7147 7393 7397 7595 7631 7658 7671 7712-7713 7752 7959 7973 8171 8285 8328 8545 8622 8823 8861 9198}}
  {input 445 way_read_word_p5 {171 177 228 268 470 478 487 489 502 746-747 753 801 833 1013 1058 1065 1078 1237 1257 1323 1331-1332 1368 1388 1622 1641-1642 1654 1823 1833 1899 1907 1944 1953 1964 1985 2165 2206 2215 2218 2230 2386 2388 2413 2561-2562 2564 2962 2964 2975 2989 3050 3101 3137-3138 3140 3317 3358 3367 3540 3561 3595 3714 3716 3723 3934 3943 3946 4116-4117 4127 4171 4289-4290 4292 4299 4453 4469 4522 4690 4702 4712 4736 4751 4780 4854 4857 4872 4882 5060 5076 5101 5151-5152 5266 5269 5288 5291 5304 5307 5327 5358 5423 5430 5433 5448 5458 5565 5652 5727-5728 5854 5859 5862 5865 5869 5883 5903 5930 6006 6017 6024 6034 6303-6304 6421 6435 6438 6440 6456 6459 6479 6582 6585 6593 6751 6879-6880 6994 7019 7138 7161 7171 7176 7383 7385 7389 7570 7582 7608 7662 7714 7723 7737 7748 8149 8158 8203 8207 8281 8299 8301 8311 8338 8438 8479 8535 8549 8734 8747-8748 8760 8779 8783 8875 8887 8889 8904 9014 9055 9111 9113 9117 9125}}
  {input 450 way_read_word_p5 {72 79 81 103 108 132 172 179-180 244 278 394 409 421 442 471 492 540 628 648 653 655 657 679 684 748 751 755-756 820 854 970 985 1018 1054 1063 1069 1116 1255 1264 1280 1324 1380 1396 1425 1546 1552 1561 1573 1623 1630-1631 1639 1644 1780 1831 1840 1856 1898 1900 1903 1908 1945 1956 1971-1972 2001 2006 2102 2104 2122 2128 2137 2198-2199 2221 2389 2416 2432 2475 2481 2532 2774-2775 2782 2791 2992 3008 3051 3055 3057 3105 3108 3535 3567 3627 3635-3636 3672 3684 3692 3729 3856 3926-3927 3945 4109 4111 4137 4202-4203 4207 4211-4212 4248 4257 4268 4305 4432 4502-4503 4510 4519 4521 4731 4778 4791 4844 4851-4853 4885 4989 5002 5050 5075 5077 5081 5085 5097 5100 5110 5145 5263 5279 5356 5420 5427-5428 5626 5636 5651 5653 5662-5663 5673 5721 5783 5813-5814 5845 5857 5932 5937 5943 6002 6004 6035 6037 6136 6154 6160 6171 6241 6252 6272 6359 6390 6425 6433 6439 6441 6445 6464 6508 6510 6513 6553 6578 6580 6613-6614 6712 6717 6730 6736 6747 6804 6809 6813-6815 6848 6999 7006 7018 7082 7129 7186 7333 7362 7364 7390 7594 7705 7746 7762 7909 7938 7961 7965-7967 8147 8151 8153 8166 8168 8170 8192 8234 8241 8247 8290 8308 8475 8537 8541 8576 8717 8719 8723 8725 8742 8746 8814 8817 9021 9051 9118-9119}}
  {input 455 way_read_word_p5 {77 104-105 124 139 176 183 242 249 279 282 436 450 473 619 629 680-681 699-700 715 752 757 759 804 818 825 855 987 1015 1027 1029 1195 1233 1256 1261 1266 1268 1284 1312 1328 1336 1369-1370 1401 1434 1588 1603 1605 1683 1771 1781 1809 1817-1818 1827 1832 1837 1844 1851 1902 1904 1912 1946 1977 1984 2010 2178-2179 2181 2201 2205 2207 2259-2260 2376 2385 2443 2483-2484 2525 2548 2553 2579 2698 2725 2746 2783 2793 2796 2806 2844 2932 2952 2961 2965 3019 3022 3059-3060 3124 3129 3155 3274 3291 3322 3330 3359 3369 3373 3382 3420 3533 3537 3555 3559 3616 3700 3705 3713 3731 3850 3877 3929 3933 3935 3941 3948 3958 4084-4085 4113 4135 4260 4275-4276 4281 4307 4310 4406 4408 4426 4511 4525 4534 4631 4661-4662 4685 4687 4697 4706 4710-4711 4713 4717 4728 4744 4747 4830 4836 4883 4886 4893 4904 4981 4983 4985 4988 5040 5045 5086-5087 5089 5102-5103 5207 5237-5238 5261 5273 5282 5286-5287 5312 5320 5323 5406 5412 5426 5429 5461-5462 5467 5469 5480 5557 5561 5564 5578 5645 5657 5660-5661 5670 5686 5713 5849 5863 5868 5880 5988 6003 6042 6056 6133 6192 6197 6212 6219 6221 6233 6237 6239 6249 6254-6255 6270 6389 6431 6564 6579 6581 6618 6621 6632 6700 6709 6795 6797 6822 6830-6831 6846 6966 6995 6997 7016 7040 7053 7095 7156 7174 7189 7208 7306 7349 7354 7380 7391 7404 7449 7455-7456 7542 7571 7573 7577 7583 7629 7668 7716 7732 7750 7763 7765 7784 7882 7930 7940 8025 8031-8032 8118 8141 8143 8167 8187 8292 8313 8321 8323 8326 8341 8346 8458 8464 8485 8501 8514 8523 8542-8543 8556 8607-8608 8694 8729 8735 8743 8763 8866 8883-8885 8897-8900 8902 8915 8917-8918 9034 9040 9061 9090 9099 9108 9152 9183-9184}}
  {input 460 way_read_word_p5 {23 25 43 49 55 73 89-91 93 99 106 114 123 136 160 170 175 181 184 217 219 225 233 236 273 307 371 391 393 395-399 401 403 411-414 451 453 465 467 472 475-477 485 493 499 598 625 631 665-666 669 682 690 736 760 793 795 798 809 812 849 858 940 947 959 967 969 973 975 979 983 988-990 1026 1028 1048 1051-1052 1056 1064 1068 1241-1243 1251 1258 1263 1275 1322 1327 1371 1374 1377 1429 1530 1534-1535 1543-1545 1547-1551 1555 1565-1566 1572 1591 1619 1625 1627-1629 1637 1645 1651 1750 1753 1801 1819 1821 1834 1842 1888 1947 1950 1961 2005 2106-2107 2110-2111 2119-2121 2123-2127 2131-2132 2148 2164 2167 2180 2195-2196 2203-2204 2212-2213 2220 2227 2239 2256 2393 2408-2409 2418 2427-2428 2464 2467 2474 2476 2487 2546 2582-2583 2586 2675 2703 2713 2715-2716 2754 2777 2780 2933 2969 2979 2984-2986 3003-3004 3040 3063 3122 3159 3162 3251 3279 3283 3287 3289 3292 3350-3351 3353 3355-3357 3365 3408 3529 3545 3560 3565 3568 3570 3572 3579 3584 3619 3626 3628 3631 3675 3734 3906 3940 3984 3987 4121 4131 4136 4141 4144 4146 4148 4155 4160 4174 4192 4206 4288 4435 4468 4482 4505 4509 4563-4564 4649 4657 4663 4707 4721 4726 4749 4782-4783 4787 4831 4889 4970 4999 5005 5007 5028 5034 5056 5080 5082-5084 5147 5166 5225 5239 5265 5302 5325 5359 5363-5364 5407 5546 5548 5559 5571 5575 5583 5604 5610 5656 5659 5685 5690 5697 5742 5801 5812 5815 5856 5872-5873 5887 5892 5896 5901 5935 5939 5941 5978 6041 6124 6135 6137 6140-6141 6151-6153 6155-6158 6180 6186 6208 6235-6236 6238 6253 6262 6274 6377 6388 6391 6417 6432 6436 6448 6468 6472 6477 6515-6517 6554 6711 6713 6716 6723 6727-6729 6731-6733 6756 6762 6785 6788 6803 6811-6812 6837 6847 6849-6850 7001-7002 7010 7014 7032 7051 7072 7086 7134 7140 7158 7197 7285 7287 7289 7311 7344 7363 7373 7381 7387-7388 7398 7405-7407 7470 7578 7586 7590 7592 7611 7627 7710 7730 7734 7771 7773 7861 7863 7865 7869 7887 7939 7949 7956-7957 7963-7964 7974 7994 8017 8046 8163 8169 8173 8184 8191 8200 8205 8224 8238 8307 8310 8342 8360 8437 8445 8496 8525 8532 8550 8558-8559 8574 8739 8744 8781 8820 8857 8868 8886 8922 8925 8936 9013 9101 9107 9126 9134-9135 9141 9150}}
  {input 465 way_read_word_p5 {22 24 52 95 141 163 221 232 246-248 280 328 363-364 373-374 376 378-379 382-383 404 407 420 428 437 444 448-449 458 462 480 484 488 494 498 526-528 560 667 674-675 683 708 712 717 794 799 808 822-823 859 883 904 938-939 949-950 952 954-958 971-972 974 978 996 1004 1020 1024-1025 1034 1039 1044 1049 1053 1061 1103-1104 1107 1133 1136 1166 1174 1176-1177 1192 1194 1199 1204-1205 1225 1245 1247 1250 1259-1260 1262 1315 1318 1335 1385 1394 1397-1400 1408 1432 1480 1486 1516 1523 1525-1526 1528 1531-1532 1559-1560 1563 1589 1596 1598 1600-1602 1617 1636 1646-1647 1662 1664 1678 1680 1705 1709 1742 1752 1768 1770 1775 1826 1835-1836 1838 1911 1970 1973-1975 2011 2013 2090 2099 2101 2108-2109 2136 2139-2142 2162 2172 2175-2177 2183 2190 2193 2238 2240 2255 2281 2285 2299 2326-2327 2353 2359 2377 2383 2394-2395 2397 2403 2407 2410 2412 2436 2445 2479-2480 2523 2529 2536-2537 2540 2577 2680 2707 2748 2762 2769 2771 2779 2781 2789 2798 2803 2902 2929 2935 2953 2957 2959 2970-2971 2973 2983 2988 2994 3012 3021 3052 3099 3102-3103 3112-3113 3116 3153 3158 3253 3256 3315 3324 3327 3331 3333 3342 3364 3478 3508 3547 3549 3562 3622 3632 3673 3678 3681 3689 3698-3699 3701 3703 3733 3827 3855 3859 3865 3895 3903 3907 3909 3918 3921 3923-3924 3931-3932 3950 3955 3968 4054 4075 4105 4123 4125 4138 4204 4249 4251 4254 4265 4274 4277 4279 4309 4403 4405 4431 4436 4441 4483 4485 4497 4499-4500 4507-4508 4516-4517 4531 4543-4544 4560 4630 4648 4654 4681 4689 4698-4699 4701 4704 4718 4720 4740 4768 4785-4786 4827 4840 4855 4884 4952 4972 4982 4995 5001 5003-5004 5006 5036 5044 5047 5053 5059 5061 5066 5071 5088 5096 5114 5121 5132 5140 5143 5206 5224 5230 5233 5257 5274-5275 5280-5281 5283 5294 5296-5297 5316 5324 5361-5362 5403 5416-5417 5431 5460 5465 5528 5558 5560 5577 5579-5582 5597 5612 5635 5637 5644 5647 5658 5664 5672 5719-5720 5723 5782 5802 5841 5850-5851 5853 5870 5900 5920 5931 5933-5934 5938 5944 5973 5979 5982-5983 6036 6043 6088 6147 6159 6173 6196 6199 6273 6284 6292 6323 6358 6378 6426-6427 6429 6446 6449 6463 6476 6507 6509 6511 6514 6549 6555 6558-6559 6612 6617 6619 6664 6734-6735 6749-6750 6773 6775 6787 6789 6796 6806 6825 6899 6907 6953 6961 6965 6991 6993 7005 7015 7024 7030 7035 7048 7089-7091 7135 7148 7154-7155 7157 7159 7187 7195 7256 7274 7288 7293 7299 7303 7360 7365 7377 7379 7386 7392 7400-7401 7413 7418 7425 7441 7508 7510 7529 7537 7565 7567 7569 7579 7591 7596 7600 7606 7628 7665-7667 7711 7724 7731 7733 7735 7850 7864 7875 7879 7941 7953 7955 7962 7968 7976 7982-7983 7989 8001 8087 8105 8116-8117 8145 8157 8161 8172 8176 8237 8242-8243 8306 8309 8339 8440 8444 8451 8455 8512 8516 8539-8540 8565 8577 8627 8660 8662-8663 8681 8692 8721 8731 8733 8737 8740 8745 8749 8752 8767-8768 8776 8780 8813 8818-8819 8882 9016 9020 9027 9031 9077 9089 9092 9110 9115-9116 9151 9153 9203}}
  {input 470 way_read_word_p5 {14 19 50 53-54 107 110 127 140 142 174 178 220 245 256 281 285 334 375 377 380-381 402 415 446-447 455 460 463 479 495 531-532 542 553 556-557 559 590 649 686 710-711 716 718 750 754 796 821 824 856-857 861-862 951 953 984 991-992 999 1003 1022-1023 1031 1036 1038 1055 1060 1074 1087 1105 1108 1118 1129 1132 1135 1198 1276 1279 1288 1292-1294 1325-1326 1330 1372 1375 1409 1428 1521-1522 1527 1533 1564 1567-1568 1594 1599 1607 1612 1614-1615 1660 1666 1684 1687 1747 1779 1800 1824 1852 1860 1864 1868-1870 1894 1901 1906 1948 1951 1976 2008 2014 2035 2055-2056 2097-2098 2129-2130 2135 2143-2144 2151 2170 2188 2191 2200 2226 2236 2241 2254 2263 2268 2282-2283 2287 2356-2357 2381 2431 2446 2478 2485 2488 2521 2526 2552 2560 2585 2632 2667 2677-2679 2681 2711 2717-2718 2732 2740-2741 2743 2766-2767 2788 2799 2802 2830-2832 2835-2836 2846 2860 2863-2864 2923 2978 3054 3056 3061 3097-3098 3128 3136 3161 3163 3167 3208 3242-3243 3254-3255 3257 3285 3293-3294 3308 3316 3319 3332 3335 3340 3343 3360 3368 3378 3407 3409 3411-3412 3422 3434-3436 3440 3496 3498-3499 3503 3509 3546 3554 3580 3583 3588 3597-3598 3630 3634 3639-3640 3674 3704 3712 3738 3741 3784 3829-3830 3832 3834-3835 3838-3839 3847 3849 3853 3863 3869-3870 3892-3893 3900 3902 3911 3951 3966-3967 3969 3982 3988 4072 4074 4079 4122 4130 4156 4164 4168 4173 4198 4208 4210 4215-4216 4250 4280 4314-4315 4317 4360 4394 4410-4411 4414-4415 4423 4466-4467 4471 4476 4479 4484 4487 4494 4530 4542 4558-4559 4586 4603 4653 4666 4670 4680 4703 4705 4708 4716 4735 4742-4743 4746 4771 4784 4788 4790 4792 4826 4881 5019 5023 5030 5041 5052 5055 5057 5068 5098 5107 5135-5136 5150 5164 5204 5229 5242 5246 5256 5284 5289 5292-5293 5319 5322 5342 5357 5360 5368 5402 5457 5471 5595 5599 5607 5611 5623 5631 5642 5674 5677 5695-5696 5698 5711-5712 5724 5726 5740 5805 5818 5822 5832-5833 5855 5894-5895 5923 5940 5985 5992 5996 6009 6022 6039 6048 6079 6123 6168 6172 6176 6188 6193 6205 6211 6213-6215 6220 6225 6228-6229 6240 6248 6250 6259 6268 6277 6356 6381 6394 6398 6408-6409 6465 6471 6474 6494 6520 6561 6568-6569 6572 6584 6592 6598 6615 6624 6655 6699 6744 6748 6752 6759 6764 6794 6801 6805 6808 6816 6824 6826 6828-6829 6835 6838 6844 6853 6891 6934-6935 6952 6958 6970 6985 6989 7017 7021 7039 7050 7075 7092 7131 7144 7185 7190 7199 7286 7292 7345 7359 7372 7414 7436 7439 7444 7447 7454 7511 7528 7534 7541 7561 7616 7624 7626 7707 7720 7766 7775 7832 7862 7868 7901 7915 7925 7935 7948 7977 7981 7990 8015 8021 8023 8086 8106 8119 8174 8204 8227 8235 8244 8282-8283 8343 8349 8352 8392 8428 8439 8441 8456 8477 8484 8497 8522 8524 8531 8534 8575 8578 8588 8596 8682 8693 8730 8736 8750 8811 8859 8919 8928 8968 9004 9015 9053-9054 9060 9098 9100 9133 9139 9195 9211}}
  {input 475 way_read_word_p5 {41-42 45 76 80 130 134-135 166 173 200 213 216 238 277 287 291 342 344 366 369-370 372 423 426-427 452 461 468 513 533-535 537-539 543-544 552 558 595 599 618 621 626-627 630 650 652 692 696 703 749 776 789 792 814 853 867 875 892 918 920 942 945-946 948 968 976-977 980 1002 1037 1046-1047 1070-1071 1089 1110-1111 1114 1134 1140 1143 1171 1175 1182 1203 1206 1232 1272 1282 1329 1333 1365 1390 1395 1430 1433 1448 1468 1496 1524 1529 1554 1575 1578 1580 1604 1665 1686 1689-1691 1751 1758 1773-1774 1782-1783 1848 1855 1858 1866 1905 1909 1941 1966 2004 2009 2024 2027-2029 2044 2094 2100 2103 2105 2133 2154 2156 2174 2189 2197 2222-2223 2242 2261-2262 2264-2267 2284 2329 2347 2399 2414 2440 2444 2470 2482 2520 2522 2527 2587 2611 2676 2682-2687 2695 2697 2699-2702 2705 2709 2727 2751-2753 2755 2757 2759 2764 2776 2797 2838 2841 2843 2990 3007 3016 3018 3020 3043 3058 3064 3096 3196 3244 3252 3258-3263 3271 3273 3275-3278 3280 3288 3296 3303 3328-3329 3345 3347 3352 3372 3379 3393 3406 3413-3414 3433 3439 3528 3566 3592 3596 3679 3736-3737 3739 3828 3836-3837 3848 3851-3852 3854 3858 3876 3879 3884 3898 3904-3905 3916 3928 3949 3964 3983 3989 3991 3993 3995 4009 4013 4027 4104 4128 4142 4152 4159 4162 4172 4195 4255 4313 4319 4339 4404 4412-4413 4424-4425 4427-4430 4434 4439 4445-4446 4452 4455 4460 4474 4480-4481 4492 4504 4524 4540 4545 4567 4569 4571-4572 4585 4587-4589 4591 4622 4628 4633 4650 4658 4682-4684 4727 4748 4766 4779 4781 4789 4821 4828 4837 4890 4895 4899 4933 4936 4950 4971 4979 4986 4990-4991 5009 5012 5020 5022 5031 5035 5037 5062-5063 5069-5070 5072 5094 5109 5133 5139 5141 5198 5212 5226 5234 5258-5260 5311 5314-5315 5318 5347 5355 5365-5366 5397 5404 5413 5466 5475 5509 5512 5547 5555 5562 5566-5567 5584 5587-5588 5591-5592 5596 5598 5600 5606 5613 5620 5628 5630 5638-5639 5643 5648 5738 5748 5750-5751 5768 5779-5780 5799 5834-5835 5878 5889 5898 5902 5918 5936 5942 5980 6038 6104 6131 6138-6139 6142-6143 6161 6183 6189 6202 6209 6218 6222-6224 6234 6246 6261 6264 6285 6287 6290 6294 6299 6350 6355 6364 6375 6410-6411 6450 6455 6466-6467 6470 6478 6499 6512 6518 6556 6678 6707 6722 6739 6765 6768 6772 6778 6781 6790-6791 6798 6800 6810 6820 6840 6842 6863 6866 6869-6870 6872-6873 6875 6890 6897 6967 6974 6988 7011-7012 7022 7025 7084 7087 7188 7193 7290 7295 7305 7307-7310 7321 7323-7325 7332 7335 7338-7340 7356 7384 7402 7440 7451 7468 7543 7546 7550 7564 7581 7588 7598 7602 7615 7648 7651 7660 7663 7761 7852 7866 7871 7881 7884-7885 7888 7896-7897 7899-7900 7904 7908 7911 7914 7916 7932 7937 7947 7960 7978 8000 8002 8016 8027-8028 8030 8044 8049 8054 8084 8122 8126 8154-8155 8160 8164 8177 8183 8196 8245 8277 8286 8296 8340 8345 8347 8383 8457 8459-8462 8476 8478 8487 8490 8500 8529 8536 8548 8553-8554 8557 8572 8591 8594 8597 8635 8695 8698 8702 8771-8772 8800 8803 8821 8858 8862-8863 8872 8888 8896 8923 8959 9017 9032-9033 9035-9038 9052 9063 9066 9082 9105 9112 9130 9132 9146 9148 9154 9167 9170 9173 9179}}
  {input 480 way_read_word_p5 {3 8 13 32 40 51 56 96-98 113 120 131 138 168 182 227 229 276 286 301 311 333 362 390 392 434-435 445 474 510-511 522-523 536 561 563 579 584 600-601 608 616-617 624 632 656 672-673 689 707 714 739 742 744 758 777 803 832 852 876 887 908-910 1010-1011 1021 1050 1077 1086 1098-1099 1109 1119-1120 1128 1139 1147 1155 1181 1249 1271 1283 1334 1431 1463 1485 1488 1490 1494 1514-1515 1553 1556-1557 1585-1586 1597 1610 1620 1632 1635 1640 1675 1685 1731 1769 1776 1808 1825 1847 1859 1891 1910 1929 1960 2007 2039 2057 2062 2064 2067 2070 2072 2091 2173 2182 2186 2208 2211 2216 2229 2251 2269 2289 2292 2323 2328 2344-2346 2349 2384 2411 2434 2504 2533 2542 2549-2551 2581 2584 2591 2595 2646 2668 2670 2696 2706 2708 2724 2739 2749-2750 2765 2784 2805 2817 2833 2837 2839 2842 2857 2861 2867 2921-2922 2925 2928 2960 2977 2987 2996 3014-3015 3046 3080 3118 3125-3127 3157 3165-3166 3171 3179-3180 3187 3222 3246 3272 3282 3295 3300 3326 3334 3338 3341 3348 3381 3415-3416 3418 3421 3437 3441 3443-3444 3447 3470 3479-3481 3486 3510-3511 3536 3551 3563-3564 3576 3586-3587 3594 3629 3669 3676 3694 3702 3752 3763 3772 3790 3820 3825-3826 3860-3861 3864 3867 3872 3890-3891 3901 3910 3914 3917 3925 3954 3990 3992 3994 3997 4046 4055-4057 4062 4073 4077 4080 4086-4087 4112 4139-4140 4170 4205 4245 4264 4270 4278 4318 4328 4331-4333 4348 4368 4398 4401-4402 4433 4437 4440 4443-4444 4448 4490 4493 4501 4565-4566 4568 4570 4616-4617 4619 4621 4626 4632 4636 4638 4640 4647 4660 4664 4667 4686 4722 4725 4732 4737 4824 4841 4846 4850 4887-4888 4891 4894 4919 4975 4984 4987 5000 5015 5018 5054 5073 5091-5092 5106 5126 5137 5146 5169 5181 5192-5193 5195 5197 5202 5208-5209 5214 5216 5222-5223 5231 5236 5240 5243 5262 5298 5301 5313 5344 5400 5422 5463 5556 5563 5576 5594 5617 5646 5649 5667 5678-5679 5682 5702 5717 5737 5741 5745 5757 5769-5771 5774 5778 5784-5785 5788 5790 5819 5838 5879 5886 5890 5955 5976 5989 5998 6005 6008 6016 6045-6046 6071 6085 6102 6127 6162 6164 6167 6169-6170 6207 6230 6243-6244 6266 6278 6288 6291 6293 6298 6302 6313 6315 6317 6344-6347 6354 6360-6361 6366 6395 6451 6496 6531 6552 6574 6647 6661 6680 6703 6714-6715 6718-6719 6740 6743 6745-6746 6769 6783 6799 6819 6854 6864 6868 6874 6876 6889 6893 6900 6925 6932 6940 6951 6954 6990 7008-7009 7029 7031 7036 7044 7047 7130 7150 7203 7276 7313 7322 7326-7327 7348 7351 7357-7358 7366-7367 7369-7370 7375-7376 7424 7426 7445 7450 7452 7501 7516 7518 7527 7530 7566 7584-7585 7587 7601 7605 7607 7618-7620 7706 7721 7726 7764 7769 7779 7813 7883 7886 7891 7898 7902-7903 7927 7934 7942-7946 7951-7952 7972 7980 7987 8024 8029 8042-8043 8052 8055 8083 8092 8103 8137 8140 8178 8182 8198-8199 8206 8248 8259 8287 8289 8300 8302 8351 8450 8463 8465 8472 8474 8480 8492 8503 8506 8509 8515 8517-8521 8528 8533 8538 8566 8568 8570 8598 8601-8603 8605 8625 8659 8668 8670 8679 8685 8713 8716 8753-8755 8757 8759 8770 8778 8782 8835 8853 8865 8873 8876 8878 8916 8921 8927 8965 9026 9039 9043 9048 9050 9056 9068 9072 9079 9085 9091 9093 9096-9097 9104 9109 9114 9120 9124 9128-9129 9142 9144 9174 9176-9178 9194 9201}}
  {input 485 way_read_word_p5 {18 20 31 33 38-39 46 62 74 122 126 159 164 222 288 299 302 306 309 312 319 331 337 340 343 346 368 386 388 405 410 433 439 454 464 483 512 514-515 541 546 554 565-566 594 607 609 614-615 622-623 638 740 863-864 872 877 882 885 888 895 907 913-914 916 919 922 944 962 964 966 981 986 1012 1030 1040 1059 1075 1088 1090 1112 1117 1130-1131 1137 1141-1142 1170 1172 1178 1183 1191 1202 1228 1265 1270 1286-1287 1290 1316 1357 1437-1438 1440 1451 1458 1461 1465 1473-1474 1481 1483 1489 1491-1492 1495 1509 1538 1540 1542 1558 1562 1579 1587 1606 1626 1663 1667 1674 1688 1693 1698 1706 1725 1746 1754 1757 1759 1761 1766-1767 1778 1790 1802-1804 1841 1845-1846 1850 1892 2015-2016 2041 2059 2061 2071 2092 2114-2116 2118 2134 2138 2155 2163 2202 2243 2250 2257 2291 2301 2307 2312 2317-2318 2322 2335 2354 2358 2380 2400-2401 2417 2435 2442 2468 2472 2524 2580 2589 2615-2616 2620 2638 2642 2666 2673-2674 2704 2712 2719-2720 2730 2737-2738 2756 2787 2792 2814 2818-2819 2827 2840 2847-2848 2862 2865 2868-2869 2871 2883 2888 2894 2898 2911 2920 2930 2934 2976 2993 2997 3002 3010-3011 3044 3048 3053 3081 3100 3156 3160 3176 3191-3192 3218 3249-3250 3284 3306-3307 3313-3314 3325 3344 3363 3375 3390-3391 3394 3402-3403 3417 3419 3438 3445 3451 3459 3474-3475 3485 3502 3552-3553 3569 3573 3575 3620 3633 3637 3732 3735 3744 3767 3769 3785 3792 3795 3798 3818-3819 3822 3831 3833 3868 3871 3889 3919 3930 3939 3957 3970-3971 3979 3996 4012 4015 4017 4035 4050-4051 4061 4078 4083 4129 4145 4151 4163 4196 4209 4213 4233 4252 4308 4311-4312 4320 4343 4345 4359 4361 4371 4374 4395 4407 4409 4447 4477 4486 4495 4506 4515 4527 4533 4546 4554-4555 4561 4573 4593 4595 4618 4639 4724 4750 4773 4835 4856 4864 4870 4896-4897 4915 4918 4924 4940 4946 4958 4969 4977-4978 4996 5010 5042-5043 5105 5119 5123 5149 5161-5162 5165 5167 5173 5194 5213 5215 5303 5310 5326 5446 5464 5470 5472-5473 5491 5494 5500 5516 5522 5534 5553-5554 5572 5585-5586 5618-5619 5621 5632-5633 5640-5641 5668 5681 5699 5701 5709 5743 5747 5749 5755 5773 5791 5808 5810-5811 5826 5860 5874 5876-5877 5891 5925 5987 5993 6049 6092 6129-6130 6132 6216-6217 6227 6271 6275 6289 6295 6300 6306-6307 6314 6319 6321 6367 6374 6384 6386-6387 6402 6412 6414 6452-6453 6524 6622-6623 6625 6668 6705-6706 6737-6738 6758 6763 6771 6780 6784 6792-6793 6859-6861 6865 6867 6871 6877-6878 6895 6909 6942 6945 6950 6957 6959 6962 6984 6986-6987 7007 7020 7026 7046 7085 7088 7094 7096 7139 7160 7168 7192 7194 7200 7222 7279 7283 7291 7294 7300 7304 7312 7314 7320 7328 7334 7347 7361 7368 7371 7374 7395-7396 7410-7411 7427 7430 7453 7473 7476 7478-7479 7521 7526 7533 7535 7560 7562-7563 7593 7597 7622-7623 7646 7661 7664 7669-7670 7672 7685 7736 7744 7768 7770 7776 7798 7860 7867 7876 7880 7910 7917 7920-7922 7924 7933 7971 7986 7999 8005-8006 8011 8047 8051 8059 8094 8109 8138-8139 8142 8159 8181 8193-8194 8202 8236 8239-8240 8246 8284 8291 8312 8320 8427 8431 8435 8443 8446 8466 8473 8511 8513 8526 8544 8547 8552 8563 8581-8582 8587 8592 8619 8714-8715 8718 8769 8774-8775 8798 8812 8815 8824 9003 9007 9049 9062 9067 9073 9087-9088 9102 9123 9157-9158 9165 9168 9172 9181 9199 9213}}
  {input 490 way_read_word_p5 {2 9 11 15 30 44 48 59 101 117 119 169 207 218 223 283 323 325 327 338 350 352 354 365 384 387 389 432 438 443 459 496 508 548 555 562 573 578 585 587 591 606 613 620 635 677 693 695 698 735 745 783 805 807 860 868 878 899 901 912 930 933 941 1009 1014 1035 1041 1043 1045 1084 1102 1124 1138 1149 1154 1163 1167 1187 1196 1200-1201 1211 1224 1253 1267 1269 1274 1278 1359 1435 1439 1454 1477 1479 1504 1517 1539 1581 1584 1590 1616 1624 1649 1668 1679 1694-1696 1707 1713-1714 1716 1723 1730 1738-1739 1741 1743 1756 1765 1777 1787 1829 1843 1853-1854 1862-1863 1933 1935 1959 2012 2030 2034 2036-2037 2047 2049-2050 2053 2065 2068 2074 2085 2093 2117 2157 2160 2166 2184 2192 2225 2234 2244 2270-2272 2290 2293 2336 2342-2343 2351 2360 2363 2366 2402 2419-2420 2426 2438-2439 2477 2486 2517 2531 2590 2592 2603-2605 2623 2635 2637 2648 2650 2669 2692 2731 2758 2772 2778 2816 2845 2850 2856 2858 2870 2877 2899 2903 2905 2912 2918-2919 2924 2927 2931 2936 2939 2942 2954 2956 3000 3005 3062 3087 3093 3111 3168 3199 3207 3213 3224 3226 3230 3245 3268-3269 3281 3374 3386 3392 3432 3446 3453 3482 3487 3495 3497 3501 3506-3507 3515 3578 3581-3582 3638 3661 3688 3743 3755-3757 3789 3800 3806 3821 3842 3844-3846 3857 3882 3908 3962 3978 3985 4002 4010-4011 4018 4058 4060 4063 4065 4070-4071 4081-4082 4091 4094 4106-4107 4147 4149 4154 4158 4214 4237 4365 4376 4397 4418-4420 4422 4458 4461 4465 4478 4496 4512 4520 4526 4547 4597 4627 4637 4643-4644 4656 4659 4674 4688 4709 4723 4734 4739 4741 4794-4795 4809 4921-4922 4941 4943 4945 4947-4948 4951 4957 4960 4962 4974 4994 4997-4998 5011 5013 5017 5021 5046 5048 5051 5064-5065 5104 5118 5124 5129 5131 5142 5144 5154 5156 5159-5160 5168 5170 5200-5201 5203 5217 5220 5232 5235 5250 5264 5277 5285 5317 5349 5371-5372 5381 5385 5415 5468 5498 5503 5511 5525-5527 5533 5538 5545 5550 5570 5573-5574 5590 5593 5622 5624 5627 5680 5692 5694 5700 5707 5715 5718 5725 5732-5733 5735-5736 5739 5744 5746 5766 5775 5789 5795 5800 5806-5807 5809 5836 5840 5875 5884 5947 5951 5961 5964 5990 6047 6067 6073 6097 6100 6112 6126 6148-6149 6163 6165 6174 6187 6194 6200 6232 6257 6276 6283 6296 6301 6309 6311-6312 6316 6322 6331 6342 6349 6351-6353 6365 6376 6382-6383 6385 6399 6416 6454 6462 6501 6523 6527 6533 6537 6540 6566-6567 6620 6643 6667 6669 6679 6686 6698 6702 6708 6724 6726 6742 6770 6774 6776 6782 6833 6851-6852 6885 6888 6892 6896 6898 6901 6923 6926 6930 6937-6938 6943-6944 6964 6968 7003 7013 7028 7042-7043 7052 7070 7083 7093 7098 7125 7132 7141 7219 7228 7240 7244 7254 7262 7273 7275 7278 7284 7316 7319 7341 7355 7408-7409 7422 7432-7433 7435 7437 7443 7458 7460 7466 7474 7477 7499 7502 7504-7506 7513-7514 7519-7520 7538 7540 7544 7589 7603 7617 7659 7676 7689 7701 7704 7708 7717 7795 7804 7816 7820 7823 7838 7849 7851 7854 7859 7870 7890 7892 7895 7923 7931 7936 7950 7984-7985 7998 8003 8012-8013 8019-8020 8026 8036 8041 8045 8050 8053 8072-8073 8075 8078-8079 8089 8095 8102 8112 8114 8180 8195 8222 8280 8371 8389 8396 8399 8408 8442 8447 8452 8454 8486 8491 8493 8499 8508 8527 8589 8595 8599 8610-8611 8617-8618 8621 8626 8637 8648 8654-8658 8665 8671 8678 8688 8690 8756 8766 8816 8822 8828 8837 8860 8947 8972 8982 8984 8990 9011 9018 9023 9028 9030 9042 9047 9069 9074-9076 9084 9163-9164 9171 9175 9193 9197 9202}}
  {input 495 way_read_word_p5 {26 29 35 70 118 125 129 187 201 230 292 313 329 332 336 339 341 355 361 367 408 457 469 491 497 500-501 506 509 516-517 529 547 550-551 574 605 611 642 646 694 701 705-706 763 806 889 897-898 903 905 915 917 926 928 932 937 943 965 1019 1033 1067 1072-1073 1076 1082 1085 1092-1093 1122 1127 1150 1160-1161 1165 1184 1189-1190 1207-1208 1277 1281 1285 1295 1353 1379 1382-1383 1444 1453 1459 1464 1493 1502 1507 1519-1520 1536 1541 1609 1611 1613 1621 1643 1650 1658 1661 1672-1673 1692 1699 1702 1704 1711-1712 1736-1737 1760 1763 1772 1784 1794 1849 1857 1861 1928 1955 1958 2020 2040 2051 2060 2069 2078 2080 2084 2095 2112 2187 2219 2228 2237 2245 2274 2276 2280 2288 2294-2295 2319 2334 2337 2350 2352 2355 2405 2421 2423-2424 2430 2505 2596 2600 2606 2610 2613 2629 2640-2641 2644-2645 2647 2654 2688 2690-2691 2693-2694 2714 2733 2736 2742 2773 2801 2804 2810 2812 2815 2852 2859 2866 2875 2895 2904 2910 2917 2926 2946 2981 2995 2999 3001 3006 3107 3164 3172 3186 3189 3205 3211-3212 3214 3216-3217 3220-3221 3223 3237 3266-3267 3270 3318 3336 3349 3354 3380 3388 3395 3423-3424 3426 3428 3442 3471 3476 3489 3504-3505 3530 3557 3571 3590-3591 3657 3740 3742 3758 3762 3765 3779 3781 3787-3788 3793-3794 3796 3799 3840 3843 3862 3866 3885 3888 3894 3936 3944 3972 4019 4029 4042 4045 4047 4069 4076 4098 4133 4157 4239 4263 4316 4324 4340 4351 4357 4363 4366 4369 4375 4378 4416 4421 4438 4442 4464 4470 4488 4538 4548 4578 4594 4596 4598 4605 4610-4611 4613 4624-4625 4641 4646 4651 4669 4678 4730 4733 4772 4774 4804 4808 4810-4811 4813 4900 4914 4917 4920 4923 4949 4963 4973 5014 5074 5099 5116 5120 5122 5127-5128 5148 5157 5182 5186-5187 5190 5219 5227 5244-5245 5254 5306 5309 5350 5370 5384 5386-5387 5389 5391 5432 5440 5476 5484 5490 5493 5496 5499 5515 5517 5519 5521 5524 5536 5539 5675-5676 5683 5688 5703-5705 5714 5729 5734 5758 5760 5762-5763 5776-5777 5786 5792-5793 5796 5803 5816 5821 5830 5861 5882 5885 5919 5922 5924 5926 5928 5949 5956 5991 6033 6040 6052 6066 6069 6074-6075 6095 6098 6101 6103 6122 6125 6128 6146 6166 6203 6206 6251 6258 6280-6281 6286 6297 6310 6320 6324 6326 6334 6336 6338-6339 6362 6368-6369 6371-6372 6379 6392 6396-6397 6406 6437 6458 6461 6495 6498 6502 6504 6525 6543 6609 6616 6628 6637 6648 6650-6651 6657 6671 6673-6674 6676-6677 6688 6701 6704 6725 6766 6779 6827 6832 6834 6856-6858 6862 6886-6887 6902-6903 6906 6910 6920-6922 6936 6948 6963 6971 7034 7041 7054 7061 7064 7076 7099 7112 7114 7117 7128 7145 7191 7198 7204 7223-7224 7239 7247 7250 7253 7255 7261 7277 7281-7282 7298 7317 7350 7352 7420 7428-7429 7431 7446 7461 7463 7465 7467 7469 7475 7483 7485 7494 7496-7498 7512 7524 7539 7547 7610 7630 7637 7640 7674-7675 7688 7690 7693 7719 7767 7772 7780 7800 7802 7807 7815 7826 7829 7831 7837 7855 7857-7858 7874 7926 7928 7996 8004 8007-8009 8018 8022 8037 8039 8061 8070 8074 8082 8088 8097 8100 8113 8115 8123 8165 8186 8190 8228 8232 8251 8253 8268 8293-8294 8297 8348 8350 8353 8356 8375 8406-8407 8426 8429-8430 8433-8434 8468-8469 8471 8498 8504 8555 8561 8580 8593 8604 8606 8613 8615 8623 8630 8638 8646 8649-8651 8664 8676 8689 8691 8699 8703 8741 8808 8827 8829 8841 8844 8856 8870-8871 8924 8932 8951 8954 8983 9002 9005-9006 9009-9010 9044 9078 9080 9094-9095 9103 9137 9156 9169 9180 9182 9189 9191 9204-9206 9210 9214}}
  {input 500 way_read_word_p5 {10 16 21 28 34 36-37 58 60-61 63 75 116 121 133 143 203 206 231 297 308 310 315-317 326 345 347-348 358 400 416 456 466 504 519 524 530 564 567 586 592-593 596-597 602 604 610 612 634 636-637 639 645 651 697 702 709 719 779 782 873 884 886 891 893 902 921 923-924 927 931 934 1042 1080 1094-1095 1101 1106 1113 1115 1121 1125-1126 1173 1180 1186 1197 1210 1212-1213 1215 1222 1230 1248 1311 1346 1356 1358 1381 1449 1462 1475 1478 1499 1501 1503 1518 1537 1570 1608 1653 1670-1671 1676 1697 1701 1708 1721 1734 1744-1745 1748-1749 1762 1786 1788-1789 1791 1798 1806 1871 1887 1922 1932 1934 1957 2019 2025 2038 2043 2054 2066 2075-2077 2079 2083 2096 2113 2185 2246-2249 2252-2253 2273 2277-2279 2302 2324-2325 2330 2333 2338 2374 2378 2429 2463 2491 2507 2510 2534 2614 2619 2633 2643 2658 2661-2662 2665 2671-2672 2710 2747 2795 2800 2813 2820-2821 2823 2851 2855 2878 2890 2896-2897 2901 2906 2909 2913-2914 2950 3039 3067 3086 3110 3177 3181-3182 3190 3209 3219 3236 3238 3241 3247-3248 3265 3286 3290 3309 3312 3337 3371 3377 3389 3396-3399 3431 3454 3493 3518 3526 3531-3532 3574 3577 3615 3650 3656 3663 3685-3686 3748 3777-3778 3797 3802 3805 3807 3813 3823 3883 3912-3913 3920 3947 3953 3965 3974-3975 3998-4000 4003 4021 4048-4049 4092 4102 4108 4150 4153 4166-4167 4191 4226 4232 4262 4329 4334 4338 4341 4353-4355 4364 4370 4372-4373 4381-4383 4388-4389 4396 4399 4459 4523 4532 4541 4549-4551 4574-4576 4580 4583 4599 4606 4629 4642 4645 4655 4758 4760 4765 4770 4796 4805 4807 4838-4839 4910 4925-4926 4934 4942 4953 4955-4956 4959 4966 4976 5008 5016 5024 5032 5067 5111 5172 5174-5175 5184 5189 5205 5218 5221 5299 5336 5346 5348 5380 5383 5390 5411 5414 5486 5495 5501-5502 5510 5518 5529 5531-5532 5542 5552 5608 5614 5616 5629 5650 5687 5731 5764 5781 5794 5912 5948 5959 5962 6051 6062 6070 6086 6093 6105 6107 6115 6256 6279 6308 6357 6370 6488 6500 6532 6535 6538 6563 6565 6627 6638 6642 6645-6646 6653 6662-6663 6670 6681 6683-6684 6691 6843 6855 6882-6884 6917 6931 6933 6941 6946 6978 6982 7027 7038 7045 7069 7074 7077 7097 7109 7115 7201 7227 7249 7252 7259 7266 7315 7403 7423 7448 7457 7459 7486 7509 7517 7522 7554 7558 7604 7614 7621 7650 7652 7673 7691 7694-7695 7774 7777 7788 7803 7835 7843 7846 7889 7894 7918 7979 7991-7992 8033-8035 8038 8040 8062 8064 8077 8090 8098 8104 8110 8130 8134 8136 8179 8213 8216 8221 8223 8226 8229 8266 8376 8379 8401 8404-8405 8414 8416 8436 8467 8579 8583 8586 8620 8640 8653 8666 8669 8673 8686 8706 8710 8712 8758 8762 8789 8792 8799 8802 8804 8842 8847 8926 8929 8941 8950 8952 8955 8971 8975 8981 8995 9012 9019 9022 9029 9041 9070 9131 9155 9159 9162 9186-9187 9196 9207}}
  {input 505 way_read_word_p5 {4 17 47 57 64-65 68-69 78 115 157 192 197 199 202 204 300 330 335 385 418 422 440 520-521 545 549 568 570-571 580 589 633 640-641 654 768 773 775 778 780-781 890 911 961 994 998 1016 1144 1146 1168-1169 1193 1209 1217 1221 1273 1320 1349 1354 1384 1452 1469 1487 1497 1510 1574 1595 1681 1720 1722 1764 1785 1793 1797 1896-1897 1925 1930 2042 2045 2058 2063 2073 2082 2086 2146 2150 2161 2171 2194 2224 2258 2275 2297-2298 2306 2308 2313-2315 2332 2339-2340 2361 2364 2367-2368 2370 2372 2379 2425 2461 2473 2496 2501 2588 2612 2617 2621 2627 2630-2631 2649 2651-2652 2656 2660 2726 2760 2763 2808 2826 2828 2834 2882 2884 2889 2891 2908 2916 2937 2940 2943-2944 2955 3049 3072 3077 3083 3109 3188 3195 3197 3203 3206 3210 3225 3227-3228 3231 3234 3264 3320 3339 3384 3404-3405 3410 3448 3458 3462 3464 3466-3467 3469 3477 3484 3488 3490-3491 3500 3512-3513 3516 3519 3522 3613 3653 3662 3683 3764 3766 3773 3775 3782-3783 3786 3801 3803 3808 3812 3814 3878 3915 3956 3976-3977 3980 4008 4016 4020 4022-4023 4034 4038 4043 4053 4064 4066-4067 4088-4089 4095 4201 4229 4238 4323 4342 4347 4349 4358 4377 4379-4380 4386 4390 4454 4491 4529 4556-4557 4584 4592 4623 4634 4652 4665 4673 4676-4677 4738 4757 4767 4793 4798 4801 4812 4822 4906 4929-4931 4939 4954 4980 4992 5025-5026 5049 5108 5177 5199 5210 5228 5241 5248 5252-5253 5308 5333-5334 5343 5369 5377 5388 5482 5497 5505-5507 5530 5535 5551 5601 5625 5684 5708 5716 5722 5753 5797 5817 5820 5829 5893 5917 5929 5945-5946 5950 5953 5957 5960 5965 6077 6081-6082 6087 6091 6094 6106 6118 6144 6150 6182 6195 6204 6263 6333 6340-6341 6373 6380 6393 6403 6405 6460 6469 6505 6521 6526 6529 6539 6541-6542 6649 6658-6659 6682 6690 6694 6697 6720-6721 6760 6777 6839 6881 6918 6928-6929 6947 6960 6969 6980 6992 7037 7062 7078 7100 7142 7196 7210 7218 7221 7225 7229 7231 7237-7238 7245-7246 7251 7257-7258 7264 7296 7301-7302 7329 7336 7416 7442 7464 7472 7481 7488 7493 7507 7523 7536 7545 7549 7552 7556 7568 7638 7653-7654 7718 7786 7794 7797 7805 7814 7819 7822 7825 7828 7830 7833-7834 7842 7853 7873 7877-7878 7905 7912 8048 8057-8058 8080-8081 8085 8093 8096 8099 8101 8111 8120 8125 8127 8144 8188-8189 8230 8249-8250 8252 8255 8261 8265 8337 8344 8355 8365 8370 8373-8374 8377-8378 8381 8390 8398 8409 8411 8448-8449 8453 8470 8482 8502 8510 8562 8600 8612 8616 8624 8629 8631 8645 8661 8672 8674-8675 8677 8680 8687 8696 8720 8765 8805-8806 8825 8831 8846 8913 8931 8957 8961 8966 8973-8974 8977 8980 8985 8987-8988 8998 9024 9046 9083 9086 9136 9138 9143 9147 9160-9161 9188 9192 9200}}
  {input 510 way_read_word_p5 {0 137 152 165 186 189 214 293 296 320-322 406 424-425 429 518 569 575-576 644 691 713 728 732-733 741 765 790 869 896 906 963 1000-1001 1032 1091 1096-1097 1145 1151 1185 1214 1216 1226-1227 1304 1309 1313 1317 1342 1344 1436 1445 1470 1482 1484 1577 1592 1648 1715 1733 1792 1884-1885 1889 1893 1918 1920 1927 2021 2046 2089 2145 2152-2153 2168 2232 2296 2362 2369 2382 2422 2433 2508-2509 2634 2636 2659 2689 2728 2761 2768 2770 2854 2873-2874 2915 2941 2945 2948 2958 2998 3009 3037 3084-3085 3193-3194 3201-3202 3232 3302 3305 3323 3346 3376 3425 3429-3430 3449-3450 3465 3494 3517 3520-3521 3534 3585 3589 3624-3625 3646 3660 3687 3747 3753 3768 3811 3824 3841 3973 3986 4001 4004-4007 4026 4030 4040-4041 4068 4096-4097 4110 4161 4165 4189 4200 4222 4231 4259 4344 4346 4362 4384 4393 4417 4457 4472 4489 4498 4536 4552 4562 4577 4579 4581-4582 4600 4602 4620 4668 4672 4675 4729 4745 4769 4800 4815 4902-4903 4909 4911-4912 4916 4935 4937 4944 4993 5033 5115 5125 5134 5155 5163 5171 5176 5179 5183 5249 5251 5300 5321 5332 5345 5353 5374 5376 5378 5398 5477-5479 5485 5487 5489 5492 5513 5520 5523 5569 5589 5691 5710 5759 5798 5824-5825 5909 5921 5967 6044 6058 6060 6068 6076 6089 6099 6145 6177-6178 6260 6328 6400-6401 6457 6485-6486 6497 6522 6536 6547 6550 6629 6634-6636 6639 6644 6652 6654 6665 6675 6753-6754 6836 6905 6914-6915 6955-6956 6973 6976-6977 7049 7060 7102 7105 7108 7126 7212 7214 7230 7233-7235 7248 7260 7318 7330 7342 7346 7353 7378 7462 7471 7487 7490-7491 7500 7531-7532 7548 7553 7609 7613 7625 7636 7645 7678 7681 7702 7715 7790 7799 7809-7811 7821 7840 7906 7929 7954 7988 8063 8066-8067 8107 8121 8128 8197 8254 8257 8260 8295 8362 8366 8380 8386-8387 8400 8402 8410 8418-8419 8432 8481 8489 8494 8507 8584-8585 8590 8614 8628 8633 8642-8643 8683-8684 8697 8700-8701 8704 8707 8773 8826 8830 8833 8843 8854 8867 8920 8938-8939 8942 8946 8949 8956 8962-8963 8976 8978 8986 8992 8994 9001 9008 9025 9057 9064 9081 9140 9166 9185 9190 9209}}
  {input 515 way_read_word_p5 {5-6 12 191 195 284 289 298 324 357 441 503 507 525 581-582 730 762 767 771 865 874 894 900 925 982 1005 1008 1017 1079 1083 1156 1301 1338 1352 1355 1366 1441 1446 1472 1476 1498 1677 1717 1727-1728 1732 1740 1795 1865 1877-1878 1880 1914-1915 1917 1919 1931 1942 2017 2022-2023 2026 2048 2052 2303-2304 2320-2321 2341 2348 2365 2373 2437 2441 2447 2456 2469 2490 2493 2506 2511 2518 2535 2597 2602 2624 2628 2639 2655 2729 2745 2807 2825 2829 2849 2853 2880 2900 2938 2949 3013 3017 3023 3032 3036 3045 3066 3069 3082 3094 3173 3200 3204 3215 3235 3304 3321 3383 3401 3427 3455 3472-3473 3514 3605 3608 3617 3621 3642 3658 3749 3771 3774 3776 3791 3804 3810 3874 3881 3922 3981 4025 4032 4036-4037 4052 4090 4093 4169 4181 4184 4188 4193 4197 4218 4234 4236 4261 4325 4350 4352 4367 4387 4400 4456 4475 4528 4553 4601 4607 4612 4671 4679 4753 4755 4776 4799 4803 4814 4819 4927 5117 5130 5153 5188 5247 5305 5329 5331 5341 5352 5375 5379 5395 5488 5540 5602 5693 5706 5730 5752 5772 5823 5828 5897 5905 6053 6072 6078 6096 6109-6111 6185 6269 6282 6325 6335 6473 6481 6484 6640 6672 6685 6687 6761 6802 6845 6904 6911-6912 6949 6975 6979 6983 7033 7073 7080-7081 7106 7111 7113 7118-7119 7143 7206-7207 7215 7220 7243 7263 7280 7297 7337 7421 7434 7438 7480 7525 7551 7555 7559 7633 7649 7656-7657 7682 7684 7687 7782-7783 7791 7793 7796 7806 7836 7839 7844 7856 7872 7893 7913 7997 8010 8014 8056 8068-8069 8129 8132 8185 8201 8225 8233 8263 8269 8271 8372 8382 8391 8395 8397 8412 8422 8425 8488 8560 8564 8567 8571 8573 8609 8632 8639 8644 8652 8705 8761 8777 8785 8790 8797 8801 8836 8839 8851 8869 8943 8948 8958 8967 9058 9208 9215}}
  {input 520 way_read_word_p5 {66-67 71 148 150 155-156 162 185 188 193 196 294-295 304-305 349 356 417 505 588 643 647 724 726 731 738 761 764 769-770 772 870-871 880-881 960 993 1006 1081 1100 1158 1162 1164 1218 1220 1223 1302 1307-1308 1321 1343 1348 1447 1460 1471 1508 1569 1593 1652 1655 1669 1700 1718-1719 1799 1876 1882-1883 1890 1913 1921 1924 1939 2158 2169 2231 2235 2316 2375 2459 2466 2489 2500 2503 2593 2598 2618 2622 2625 2653 2722 2809 2811 2824 2893 2951 3034-3035 3042 3065 3068 3071 3074-3076 3079 3169 3174-3175 3178 3198 3229 3298 3310 3385 3387 3400 3456 3460-3461 3492 3524-3525 3527 3593 3606 3611 3655 3745 3750-3751 3770 3780 3817 3896-3897 3899 3952 3959-3960 4024 4044 4099 4101 4103 4180 4182 4186 4217 4219 4221 4321 4326-4327 4330 4356 4450 4473 4535 4614 4759 4763 4892 4898 4908 4968 5038 5112-5113 5138 5158 5196 5255 5339 5373 5474 5508 5544 5549 5609 5689 5754 5831 5881 5908 5915 5952 5954 5966 6061 6065 6198 6226 6327 6330 6404 6407 6491 6493 6528 6530 6641 6660 6692 6741 6916 6924 6927 6981 7057 7059 7071 7116 7123 7202 7226 7241 7419 7482 7492 7503 7557 7612 7635 7647 7680 7692 7699 7778 7781 7789 7801 7812 7824 7827 8108 8124 8131 8133 8135 8209 8212 8264 8267 8270 8278 8363 8385 8413 8415 8505 8530 8708-8709 8711 8764 8809 8840 8845 8944 8953 8989 8991 8996 9065 9106 9149}}
  {input 525 way_read_word_p5 {27 149 153 158 190 205 211 290 303 603 725 729 734 766 787 866 879 1123 1179 1305 1310 1340 1347 1364 1443 1467 1657 1682 1703 1726 1755 1796 1881 1886 1916 2018 2031 2033 2233 2310 2331 2457 2460 2494 2497-2498 2594 2599 2601 2608-2609 2626 2721 2822 2907 3033 3070 3073 3170 3183-3185 3297 3523 3599 3612 3618 3643 3645 3648 3652 3659 3754 3880 3961 3963 4031 4059 4100 4187 4194 4220 4223-4225 4227-4228 4243 4322 4449 4462 4537 4539 4754 4762 4775 4797 4905 4907 4928 5335 5338 5351 5481 5483 5504 5914 6050 6054-6055 6057 6083 6114 6190 6329 6490 6492 6503 6626 6630-6631 6633 6656 6696 6841 6972 7063 7067 7104 7209 7211 7213 7216-7217 7267-7268 7272 7417 7639 7643 7679 7785 7787 7792 7817 7848 7993 7995 8214 8219-8220 8275 8354 8357 8364 8367-8368 8393 8403 8788 8795 8930 8933 8940 8964 8969 8979 9000 9145}}
  {input 530 way_read_word_p5 {1 161 314 351 353 359-360 419 577 737 774 788 929 935-936 995 1456 1500 1506 1571 1618 1923 1940 2032 2147 2305 2309 2453-2454 2657 2663-2664 2734 2872 2881 2885-2886 3233 3239-3240 3483 3604 3609 3641 3644 3647 3651 3667 3670 3809 3886 4175 4185 4235 4246 4337 4608 4635 4764 4777 4802 4816 4820 4901 4938 4961 4965 4967 5027 5039 5330 5396 5514 5537 5541 5543 5568 5603 5615 5761 5765 5787 5911 5916 5968 6090 6108 6113 6117 6121 6179 6184 6201 6267 6305 6337 6363 6487 6666 6689 6693 6755 6767 6939 7103 7107 7232 7236 7242 7265 7270 7412 7415 7644 7683 7808 7818 7841 7845 7847 8091 8358-8359 8361 8369 8384 8394 8417 8420 8483 8634 8667 8796 8807 8934-8935 8937 8960 8970 8993 8997}}
  {input 535 way_read_word_p5 {145-147 167 194 318 431 572 722-723 743 1007 1152-1153 1157 1159 1188 1289 1297 1351 1466 1505 1511-1513 1576 1656 1724 1729 1735 1874-1875 1895 2081 2087-2088 2300 2371 2449 2452 2465 2495 2723 2744 2876 2892 2947 3027-3030 3041 3078 3092 3299 3311 3457 3463 3468 3601 3649 3746 3760-3761 3815-3816 3873 3875 4028 4033 4178-4179 4336 4385 4391-4392 4451 4609 4752 4756 4761 5178 5180 5185 5328 5337 5340 5392 5756 5804 5827 5904 5910 5958 5963 5974 6059 6063 6119 6348 6480 6483 6489 6544 6548 6695 6913 7065 7068 7079 7101 7124 7331 7343 7489 7632 7642 7655 7677 7700 7907 7919 8060 8065 8076 8256 8258 8388 8421 8424 8569 8641 8784 8832 8834 8852 8945 8999 9045 9059 9071}}
  {input 540 way_read_word_p5 {583 1219 1300 1314 1339 1341 1350 1450 1455 1583 1659 1926 2159 2450-2451 2462 2471 2515-2516 2607 2879 3026 3038 3047 3091 3452 3614 3668 4039 4190 4199 4244 4335 4463 4604 4806 4913 4964 5382 5971 6064 6332 6343 6482 6534 6908 7058 7066 7205 7515 7641 8208 8218 8231 8276 8423 8495 8636 8787 8793-8794 9212}}
  {input 545 way_read_word_p5 {154 430 721 1306 1337 1363 1582 1873 2492 2499 2502 2887 3602-3603 3623 4932 6080 6116 7120 7634 8215 8272 8786 8791}}
  {input 550 way_read_word_p5 {144 208 720 784 1345 1442 1457 1872 2448 3024 3088 3887 4176 4817 5393 6084 6120 6265 6545 7110 7121 7269 7696-7697 8211 8217 8262 8838 8848-8849}}
  {input 555 way_read_word_p5 {198 212 1148 1360 1936 2311 2458 3600 3654 3759 4230 4240 5211 5927 5972 6191 7056 7271 7484 7686 8210 8647}}
  {input 560 way_read_word_p5 {209-210 727 785 791 1298-1299 1319 1361 1879 1937-1938 2455 2513 3025 3031 3090 3095 3610 3665-3666 4177 4241 4818 5767 5913 5970 8273}}
  {input 565 way_read_word_p5 {7 786 1362 2514 2735 3089 3607 3664 4183 4242 4615 5191 5394 5907 6546}}
  {input 570 way_read_word_p5 {1296 1943 2519 3671 4247 5906 8274}}
  {input 575 way_read_word_p5 {151 2512 4823 5399 5969 6919 7122 7698 7703 8071 8850}}
  {input 580 way_read_word_p5 {1303 5975 6551 7495 8855}}
  {input 585 way_read_word_p5 {215 1367 8279}}
  {input 600 way_read_word_p5 {7127}}
}
dict set part_port_budgets sfl_data_way {
  {input 1340 array_way_addr_fill {0-5 7}}
  {input 1350 array_way_addr_fill {6}}
  {input 980 array_way_addr_held {0-7}}
  {input 970 array_way_addr_p4 {0-7}}
  {input 1265 array_way_addr_p7 {0-7}}
  {input 985 array_way_select {2}}
  {input 1245 array_way_select {0}}
  {input 1340 array_way_select {1}}
  {input 1545 array_way_select {3}}
  {input 1550 array_way_select {4}}
  {input 990 array_way_sub_bank_p5 {}}
  {input 1270 array_way_word_fill {32 56 99 147 150 160 168 173 218 232 238 240 303 341 408 456 463 485 487-488}}
  {input 1275 array_way_word_fill {0 2 10 13 16-17 20-23 25 27-31 35-36 38-39 43-44 49-52 54 58 62 74-75 82-83 85-88 90-93 95-98 100 102-104 106 108 110-112 114 116-117 119-120 122 126-128 131 135 148 154 156-159 161 164-167 169-170 174-176 184 187-190 192 194 200-201 216 222 224-225 229-230 233-235 237 239 241-247 250 252 254-255 257-258 260-264 268 272-273 275 277-279 288-289 291 295-296 298 300-302 309 313-315 317-318 320 322 324-328 331-334 336 338 340 342-345 349-351 360 365-366 372 377 385 387 392 395 397-400 407 412 414 416 419 421-423 434 442 445 447-449 452 455 457-458 460 462 464 466 468 471 474 477-479 486 493 495 507 510 512 517 519 521 524-527 531 538-540 543-544 547 550-552 556 558 563 565-567}}
  {input 1280 array_way_word_fill {12 34 40 42 48 129 133 153 183 195 198-199 202 206 231 259 274 297 310-311 319 323 446 470 494 514 520 529 534 542 557 561}}
  {input 1285 array_way_word_fill {3 5 9 15 19 37 45 55 61 63 78 80-81 84 89 107 113 118 121 123-124 130 144-146 172 179-180 182 186 191 196 205 217 226 228 236 249 266 276 294 299 305 307 321 329-330 337 339 348 363 368-370 375 380 383-384 389-391 401 413 415 420 435 437 441 443 454 459 461 467 480-482 484 509 516 528 536-537 549 555 564}}
  {input 1290 array_way_word_fill {4 6 8 11 14 18 26 46 57 59 76 94 101 109 115 134 152 162-163 178 203 207 219 221 223 227 267 271 290 304 308 312 316 335 373 376 379 381 393 396 403 405 411 417 433 438-439 444 451 472 476 489-492 505-506 513 515 518 523 530 532 535 554 559-560 562}}
  {input 1295 array_way_word_fill {24 33 53 60 72 105 132 151 155 181 185 193 197 204 248 306 361-362 374 382 469 473 504 553}}
  {input 1300 array_way_word_fill {41 47 73 77 79 125 149 171 220 253 256 269-270 292 346-347 364 371 386 388 404 406 409-410 418 436 440 453 465 475 483 508 546 548}}
  {input 1305 array_way_word_fill {1 7 402 450 511 533}}
  {input 1310 array_way_word_fill {177 251 265 293 367 378 432 522 541 545}}
  {input 1325 array_way_word_fill {394}}
  {input 1365 array_way_word_fill {142}}
  {input 1385 array_way_word_fill {214 286 358 430}}
  {input 1395 array_way_word_fill {574}}
  {input 1405 array_way_word_fill {70 502}}
  {input 1420 array_way_word_fill {140-141 284}}
  {input 1425 array_way_word_fill {210}}
  {input 1430 array_way_word_fill {136 138-139}}
  {input 1435 array_way_word_fill {66 69 282 285 496 498 500 568}}
  {input 1440 array_way_word_fill {352 355 497}}
  {input 1445 array_way_word_fill {137 354 357}}
  {input 1450 array_way_word_fill {67 212 425 569}}
  {input 1455 array_way_word_fill {68 208-209 213 280 356 424 426 499 571}}
  {input 1460 array_way_word_fill {64 428-429}}
  {input 1465 array_way_word_fill {65 211 283 501 570}}
  {input 1470 array_way_word_fill {281 353 572-573}}
  {input 1485 array_way_word_fill {427}}
  {input 1495 array_way_word_fill {143}}
  {input 1510 array_way_word_fill {503}}
  {input 1515 array_way_word_fill {287}}
  {input 1525 array_way_word_fill {215}}
  {input 1535 array_way_word_fill {71 359 575}}
  {input 1550 array_way_word_fill {431}}
  {input 970 array_way_word_held {0-575}}
  {input 955 array_way_word_p7 {0-575}}
  {output 1420 way_array_word_p5 {215}}
  {output 1425 way_array_word_p5 {210}}
  {output 1435 way_array_word_p5 {209}}
  {output 1445 way_array_word_p5 {7}}
  {output 1450 way_array_word_p5 {1 144 198 208 359 419 431 572}}
  {output 1455 way_array_word_p5 {146 167 212 353}}
  {output 1460 way_array_word_p5 {27 151 153 290 360 505}}
  {output 1465 way_array_word_p5 {71 147 154-155}}
  {output 1470 way_array_word_p5 {12 137 145 156 161 211 293-295 303-305 320 324 575}}
  {output 1475 way_array_word_p5 {64-65 67 148 190 193 214 298 330 425 441 568}}
  {output 1480 way_array_word_p5 {4 57 68-69 150 157 185 192 194 199 317 326 345 348 358 385 417-418 424 503 507 569}}
  {output 1485 way_array_word_p5 {0 5 21 34 61 70 121 149 152 162 196 202-203 206 297 315 318 347 351 355-356 430 466 491 500 509 519 545 550 570 574}}
  {output 1490 way_array_word_p5 {2 6 15-17 35-37 44 60 63 101 125 169 186-187 189 191 204 230-231 284 292 308 314 323 335 341 349 352 384 389 438 440 443 496 516 520-521 549 551}}
  {output 1495 way_array_word_p5 {26 66 122 133 159 165 188 197 205 207 289 302 306 309 321-322 337 340 346 350 354 357 361 365 368 388 406 497 515 546-548 562}}
  {output 1500 way_array_word_p5 {3 9-10 29 31-33 38 56 59 78 117 126 164 168 201 227 310-313 329 331-333 338-339 343 367 390 456-457 483 518 522-523 541 565 573}}
  {output 1505 way_array_word_p5 {8 11 13 18 28 30 39 48 80 115 119 131 195 200 229 238 291 299-301 316 325 336 366 386 410 464 504 525 534 538 552 561 564 567}}
  {output 1510 way_array_word_p5 {19 50-51 58 62 74-76 129-130 134-135 158 182 220 286 319 327 342 369-370 372 405 416 422-423 427 429 454 508 517 530 533 555 559 566}}
  {output 1515 way_array_word_p5 {14 20 24 40 42 45-47 110 138 166 173 232 248 280 287-288 328 334 344 363 402 408 428 433-435 445-447 455 460 463 498 524 526-527 535-536 542 553-554 556-557 560 571}}
  {output 1520 way_array_word_p5 {22 25 41 49 73 91 93 96 113 118 127 140 163 178 213 219 223 233 276 281 307 362 371 378-379 382-383 387 391-392 395-396 398 404 412-414 420 444 448-449 458 462 465 472 474 480 484 488 499 501 506 511 513 528 539 563}}
  {output 1525 way_array_word_p5 {43 55 90 114 116 124 141-142 160 176 181 184 218 222 256 279 282-283 285 296 364 373 375 377 380 393 397 399 401 403 407 426 432 436 439 451 453 461 475-476 494-495 510 514 529 531-532}}
  {output 1530 way_array_word_p5 {23 52-54 72 81 89 97 103 132 136 175 242 244-245 273 277-278 376 394 400 411 442 459 467 479 492 512 537 540}}
  {output 1535 way_array_word_p5 {99 105 120 123 171-172 174 177 179-180 216 228 236 246 381 409 437 452 469 473 477 493 502}}
  {output 1540 way_array_word_p5 {85 95 104 108-109 139 143 247 249 275 374 415 468 471 478 489-490 543-544}}
  {output 1545 way_array_word_p5 {77 79 106-107 112 128 170 183 225 243 421 450 558}}
  {output 1550 way_array_word_p5 {98 217 262 274 470}}
  {output 1555 way_array_word_p5 {82 221 485 487}}
  {output 1560 way_array_word_p5 {94 100 240 251 259 481 486}}
  {output 1565 way_array_word_p5 {83 86 102 224 226 239 253 257 264}}
  {output 1570 way_array_word_p5 {87-88 234 250 255 271 482}}
  {output 1575 way_array_word_p5 {92 111 258 260}}
  {output 1580 way_array_word_p5 {235 237 254 261}}
  {output 1585 way_array_word_p5 {263 265 269}}
  {output 1590 way_array_word_p5 {267-268}}
  {output 1595 way_array_word_p5 {84 252 266}}
  {output 1600 way_array_word_p5 {241 272}}
  {output 1605 way_array_word_p5 {270}}
}
dict set part_port_budgets sfl_data_write {
  {input 790 read_write_line_p6 {141-142 145 185 187-191 256}}
  {input 795 read_write_line_p6 {138 143-144 146 153 156-157 159-161 170-171 174-176 209-210 217 225 232 234 239-240 247-248 251 398 402 405 410 413 415-416 428 432 436 439 444 447 462 468-469 472-473 475-485 487 490-491 500 508 516-519}}
  {input 800 read_write_line_p6 {136 140 149-151 158 162 165 168-169 172-173 177-178 182-184 186 192 194-204 206-208 211-213 219 221 223 226 228-231 233 236-238 241-242 250 257 259 261 263 392-393 395-397 400-401 403-404 407-409 411-412 414 418 422 426 430 433-435 438 443 446 449-450 453 456 459-461 464 467 470-471 474 486 488-489 492-496 504 506-507 512-515}}
  {input 805 read_write_line_p6 {147 164 193 218 394 419}}
  {input 815 read_write_line_p6 {54 62 92 249 311-312}}
  {input 820 read_write_line_p6 {10-11 16-17 20 23-25 28 31-36 39-40 42-44 46-52 55-56 59 63-64 71 76 80 82-83 85 87 90-91 93-98 102-106 110-112 114 118 122 126-128 131 133 135 215-216 222 224 244-246 252-255 262 270 274 279-281 285-288 292 296 300 302-304 308-310 318-320 324-327 330-331 333-334 337-338 340 343-353 360 366 376 378-379 381 384 417 420 423-424 427 431 440 448 465-466 502-503}}
  {input 825 read_write_line_p6 {8 14 21-22 26 30 38 41 60 65-67 69 73 77 79 81 84 86 88-89 100-101 107 109 113 115 117 119 123 129-130 139 148 166-167 180 214 220 235 243 258 260 265-267 271 273 278 282 284 291 293-295 298 301 305-307 315 317 321 329 332 339 341-342 354-358 362 369-371 375 377 380 383 385 387 389 391 406 437 442 451 454-455 457-458 497-499}}
  {input 830 read_write_line_p6 {152 154}}
  {input 840 read_write_line_p6 {323 368}}
  {input 845 read_write_line_p6 {13 27 29 37 45 53 58 61 70 72 108 116 120-121 124-125 155 269 272 275 277 299 316 322 328 336 359 363 367 372 374 382 390 421 429 452 505 510-511}}
  {input 850 read_write_line_p6 {12 19 68 74-75 78 99 132 163 205 227 264 268 276 290 297 314 361 386 388 425 463}}
  {input 855 read_write_line_p6 {2}}
  {input 865 read_write_line_p6 {5-6 18 181 445}}
  {input 870 read_write_line_p6 {0 3 15 179 289 364-365 373 399 441}}
  {input 875 read_write_line_p6 {57 137 509}}
  {input 880 read_write_line_p6 {4 7}}
  {input 885 read_write_line_p6 {501}}
  {input 895 read_write_line_p6 {9 283 313 335}}
  {input 915 read_write_line_p6 {1}}
  {input 920 read_write_line_p6 {134}}
  {input 940 read_write_stage_p6 {12}}
  {input 1020 read_write_stage_p6 {0-11}}
  {output 1310 write_access_stage_p7 {4-11}}
  {output 1585 write_access_stage_p7 {12}}
  {output 1640 write_access_stage_p7 {1}}
  {output 1650 write_access_stage_p7 {2-3}}
  {output 1655 write_access_stage_p7 {0}}
  {output 1025 write_way_word_p7 {0-575}}
}
# END GENERATED PART BUDGETS sfl_data_array
# BEGIN GENERATED PART BUDGETS sfl_axi_master
# Written by syn/port_budget.py --parent sfl_axi_master from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_axi_reader {
  {output 560 axi_araddr {0-47}}
  {output 560 axi_arburst {0-1}}
  {output 560 axi_arcache {0-3}}
  {output 560 axi_arid {0-5}}
  {output 560 axi_arlen {0-7}}
  {output 560 axi_arprot {0-2}}
  {input 560 axi_arready {}}
  {output 560 axi_arsize {0-2}}
  {output 560 axi_arvalid {}}
  {output 1035 axi_mshr_accept_tag {5}}
  {output 1045 axi_mshr_accept_tag {4}}
  {output 1055 axi_mshr_accept_tag {2-3}}
  {output 1065 axi_mshr_accept_tag {0-1}}
  {output 1000 axi_mshr_accept_valid {}}
  {output 810 axi_mshr_read_req_ready {}}
  {output 810 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
  {output 815 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 382-383 391 395-398 401-402 410-411 413-414 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 489-490 497-500 506 518-519}}
  {output 820 axi_mshr_read_rsp {376 408-409 418 423 485 494-495 505}}
  {output 840 axi_mshr_read_rsp {122 520}}
  {output 850 axi_mshr_read_rsp {0}}
  {output 1320 axi_mshr_read_rsp {526}}
  {output 1360 axi_mshr_read_rsp {525}}
  {output 1370 axi_mshr_read_rsp {523}}
  {output 1385 axi_mshr_read_rsp {521}}
  {output 1390 axi_mshr_read_rsp {524}}
  {output 1395 axi_mshr_read_rsp {522}}
  {output 1390 axi_mshr_read_rsp_valid {}}
  {input 560 axi_rdata {0-511}}
  {output 900 axi_read_err_event {44-83}}
  {output 920 axi_read_err_event {86}}
  {output 930 axi_read_err_event {43 84}}
  {output 940 axi_read_err_event {8-9}}
  {output 945 axi_read_err_event {16-21}}
  {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
  {output 1025 axi_read_err_event {5}}
  {input 560 axi_rid {0-5}}
  {input 560 axi_rlast {}}
  {output 560 axi_rready {}}
  {input 560 axi_rresp {0-1}}
  {input 560 axi_ruser {0-7}}
  {input 560 axi_rvalid {}}
  {input 1155 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-40}}
  {input 1160 mshr_axi_read_req {41-42 44-46}}
  {input 1165 mshr_axi_read_req {9 17 20 25 30 43 47}}
  {input 885 mshr_axi_read_req_valid {}}
  {input 1555 mshr_axi_read_rsp_ready {}}
}
dict set part_port_budgets sfl_axi_writer {
  {output 560 axi_awaddr {0-47}}
  {output 560 axi_awburst {0-1}}
  {output 560 axi_awcache {0-3}}
  {output 560 axi_awid {0-5}}
  {output 560 axi_awlen {0-7}}
  {output 560 axi_awprot {0-2}}
  {input 560 axi_awready {}}
  {output 560 axi_awsize {0-2}}
  {output 560 axi_awvalid {}}
  {input 560 axi_bid {0-5}}
  {output 560 axi_bready {}}
  {input 560 axi_bresp {0-1}}
  {input 560 axi_bvalid {}}
  {output 820 axi_wbb_write_req_ready {}}
  {output 1025 axi_wbb_write_rsp {0}}
  {output 1210 axi_wbb_write_rsp {1}}
  {output 1225 axi_wbb_write_rsp {3}}
  {output 1230 axi_wbb_write_rsp {2 6}}
  {output 1240 axi_wbb_write_rsp {4}}
  {output 1250 axi_wbb_write_rsp {5}}
  {output 1235 axi_wbb_write_rsp_valid {}}
  {output 560 axi_wdata {0-511}}
  {output 560 axi_wlast {}}
  {input 560 axi_wready {}}
  {output 910 axi_write_err_event {45-83}}
  {output 930 axi_write_err_event {85}}
  {output 935 axi_write_err_event {8-9}}
  {output 940 axi_write_err_event {43-44 84}}
  {output 945 axi_write_err_event {16-21}}
  {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
  {output 560 axi_wstrb {0-63}}
  {output 560 axi_wuser {0-7}}
  {output 560 axi_wvalid {}}
  {input 760 wbb_axi_write_req {584-591 593-625}}
  {input 765 wbb_axi_write_req {592}}
  {input 800 wbb_axi_write_req {0-583}}
  {input 960 wbb_axi_write_req {626-629 631}}
  {input 965 wbb_axi_write_req {630}}
  {input 530 wbb_axi_write_req_valid {}}
}
# END GENERATED PART BUDGETS sfl_axi_master
# END PART BUDGETS

set design [current_design]

# PART TOPS
# A part of a large unit takes the budgets of its own generated block.
set design_budgets {}
set design_budgeted 0
if { [dict exists $unit_port_budgets $design] } {
  set design_budgets [dict get $unit_port_budgets $design]
  set design_budgeted 1
} elseif { [dict exists $part_port_budgets $design] } {
  set design_budgets [dict get $part_port_budgets $design]
  set design_budgeted 1
}

# A unit laid out as its own top has its own clock tree, while its
# neighbours' flops sit on the same balanced tree as its own. Its port delays
# are therefore taken from the clock at one of its flops, so that the
# insertion delay of its tree is not counted as a hold margin on the inputs
# or as lost time on the outputs.
set reference_args {}
if { $design_budgeted } {
  set reference_args [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

set_input_delay -clock $clk_name -max $input_max {*}$reference_args $data_inputs
set_input_delay -clock $clk_name -min $input_min {*}$reference_args $data_inputs
set_output_delay -clock $clk_name -max $output_max {*}$reference_args [all_outputs]
set_output_delay -clock $clk_name -min $output_min {*}$reference_args [all_outputs]

# UNIT PORT BUDGETS
# A unit laid out as its own top meets other units, not the neighbour blocks,
# on most of its ports. Those ports get a share of the period taken from the
# synthesized timing of both sides, so that the driver's output delay, the
# route and the receiver's input delay add up to the period. The earliest
# input is still a flop's clock-to-output with no logic, and every driver in
# the slice must hold its output that long, so both minimum budgets are 35 ps.
# The slice's own ports keep the budgets above.
set unit_input_min 35
set unit_output_min -35

# A budget bit that is not a port of the top, or is a port of the other
# direction, was budgeted from other RTL. It stops a layout (make pnr sets
# SFL_BUDGET_CHECK to strict), and is counted in any other run, because a
# synthesis for port timing or a netlist is made before its budgets are.
set budgeted_bits 0
set unmatched {}
foreach budget $design_budgets {
  lassign $budget direction delay bus bits
  set names {}
  if { $bits == "" } {
    lappend names $bus
  }
  foreach run $bits {
    lassign [split $run -] first last
    if { $last == "" } {
      set last $first
    }
    for { set bit $first } { $bit <= $last } { incr bit } {
      lappend names "$bus\[$bit\]"
    }
  }
  set ports {}
  foreach name $names {
    set port [get_ports -quiet $name]
    if { [llength $port] == 1 && [get_property $port direction] == $direction } {
      lappend ports $port
    } else {
      lappend unmatched "$direction $name"
    }
  }
  if { [llength $ports] == 0 } {
    continue
  }
  incr budgeted_bits [llength $ports]
  if { $direction == "input" } {
    set_input_delay -clock $clk_name -max $delay {*}$reference_args $ports
    set_input_delay -clock $clk_name -min $unit_input_min {*}$reference_args $ports
  } else {
    set_output_delay -clock $clk_name -max $delay {*}$reference_args $ports
    set_output_delay -clock $clk_name -min $unit_output_min {*}$reference_args $ports
  }
}
if { $design_budgeted } {
  puts "port budgets of $design: $budgeted_bits bits set,\
    [llength $unmatched] not matched"
}
if { [llength $unmatched] > 0 } {
  set message "[llength $unmatched] budget bits of $design match no port of that\
    direction, regenerate the budgets (first: [lrange $unmatched 0 4])"
  if { [info exists ::env(SFL_BUDGET_CHECK)] && $::env(SFL_BUDGET_CHECK) == "strict" } {
    error $message
  }
  puts "WARNING: $message"
}

# rst_n carries the same budgets as the other inputs and is timed after
# placement, when the reset tree is buffered. Before that the synthesis
# report and the early layout stages turn recovery and removal checks off,
# so the reset reaches only data pins there.

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
